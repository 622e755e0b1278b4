#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kSweepLimit = 40ull * kSets + 40000;
constexpr uint64_t kScrubStepSlack = 64;
constexpr uint32_t kCeTableEntries = DORL_CE_ENTRIES;
constexpr int kNoWays = 62;

// each time bound adds one APB poll, which may start just inside the bound
constexpr uint64_t kPollSlack = 12;
constexpr uint64_t kRetireStepLimit = 64 + kPollSlack;
constexpr uint64_t kSetWayLimit = 64 + kPollSlack;
constexpr uint64_t kEmptySweepLimit = 4 * uint64_t(kSets) + kPollSlack;
constexpr uint64_t kCoveredLineCycles = 24;
constexpr uint64_t kSetStepHoldLimit = 64;

// open steps of a slice share one marker release and one line read every two cycles
constexpr uint64_t kStepFixedCycles = 32;
constexpr uint64_t kStreamLineCycles = 2;
// requests to other sets delay each covered line at the tag pipeline
constexpr uint64_t kOtherTrafficLineCycles = 4;
// a set this far into the sweep is reached after the first timed read has started
constexpr int kSweepLead = 64;

uint16_t slice_addr(int slice, uint16_t offset) { return uint16_t(kRegSliceBase + kRegSliceStride * slice + offset); }

uint16_t occ_addr(int slice, int part) { return slice_addr(slice, uint16_t(kSregOccBase + 4 * part)); }

uint32_t must_read(Env& env, uint16_t addr, const char* name) {
  bool error = false;
  const uint32_t value = env.apb_read(addr, &error);
  if (error) fail("%s (%04x) read answered with pslverr", name, addr);
  return value;
}

bool must_write(Env& env, uint16_t addr, uint32_t value, const char* name) {
  if (env.apb_write(addr, value)) return true;
  fail("%s (%04x) write of %08x answered with pslverr", name, addr, value);
  return false;
}

struct MaintCmd {
  uint32_t op = DORL_MAINT_CLEAN_INV;
  uint32_t scope = DORL_MAINT_PART;
  uint64_t first = 0;
  uint64_t last = 0;
  int part = 0;
  int slice = 0;
  int set = 0;
  int way = 0;
};

Op model_op(uint32_t op) {
  if (op == DORL_MAINT_CLEAN) return Op::Clean;
  if (op == DORL_MAINT_CLEAN_INV) return Op::CleanInv;
  return Op::Inv;
}

bool maint_params(Env& env, const MaintCmd& cmd) {
  bool ok = true;
  if (cmd.scope == DORL_MAINT_RANGE) {
    const uint64_t first = cmd.first << 6;
    const uint64_t last = cmd.last << 6;
    ok &= must_write(env, DORL_REG_MAINT_ADDR_LO, uint32_t(first), "RegMaintAddrLo");
    ok &= must_write(env, DORL_REG_MAINT_ADDR_HI, uint32_t(first >> 32), "RegMaintAddrHi");
    ok &= must_write(env, DORL_REG_MAINT_LIMIT_LO, uint32_t(last), "RegMaintLimitLo");
    ok &= must_write(env, DORL_REG_MAINT_LIMIT_HI, uint32_t(last >> 32), "RegMaintLimitHi");
  } else if (cmd.scope == DORL_MAINT_PART) {
    ok &= must_write(env, DORL_REG_MAINT_PART, uint32_t(cmd.part), "RegMaintPart");
  } else {
    ok &= must_write(env, DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(uint32_t(cmd.slice), uint32_t(cmd.set), uint32_t(cmd.way)),
                     "RegMaintSetWay");
  }
  return ok;
}

bool maint_start(Env& env, const MaintCmd& cmd) {
  if (!maint_params(env, cmd)) return false;
  return must_write(env, DORL_REG_MAINT_CMD, DORL_MAINT_CMD(cmd.op, cmd.scope), "RegMaintCmd");
}

bool maint_busy(Env& env) {
  bool error = false;
  const uint32_t status = env.apb_read(DORL_REG_MAINT_STATUS, &error);
  return !error && (status & DORL_MAINT_BUSY);
}

// a whole operation, with the model told which lines it covers
int64_t maint_run(Env& env, const MaintCmd& cmd, const std::vector<uint64_t>& exact, const std::vector<uint64_t>& maybe,
                  uint64_t limit = kSweepLimit) {
  if (!maint_start(env, cmd)) return -1;
  const uint64_t id = env.model.maint_begin(model_op(cmd.op), exact, maybe);
  const int64_t taken = maint_wait(env, limit);
  env.model.maint_end(id);
  return taken;
}

bool scrub_on(Env& env, uint32_t interval) {
  return must_write(env, kRegScrubInterval, interval, "RegScrubInterval") &&
         must_write(env, DORL_REG_SCRUB_CTRL, DORL_SCRUB_ENABLE, "RegScrubCtrl");
}

void scrub_off(Env& env) { must_write(env, DORL_REG_SCRUB_CTRL, 0, "RegScrubCtrl"); }

// waits until every set has been scrubbed after this call. the position read here may already be past the set
// where the walk resumed, so the walk must come round beyond it, and a second wrap covers the last set.
bool scrub_pass(Env& env, int slice, uint64_t limit) {
  const uint16_t passes = slice_addr(slice, DORL_SREG_SCRUB_PASSES);
  const uint16_t position = slice_addr(slice, DORL_SREG_SCRUB_POS);
  const uint32_t before = must_read(env, passes, "SregScrubPasses");
  const uint32_t resumed = must_read(env, position, "SregScrubPos");
  const uint64_t start = g_now;
  while (g_now - start < limit && !g_stop) {
    bool error = false;
    const uint32_t now = env.apb_read(passes, &error);
    const uint32_t next = env.apb_read(position, &error);
    if (error) return false;
    if (now >= before + 2 || (now == before + 1 && next > resumed)) {
      env.run(kScrubStepSlack);
      return true;
    }
    env.run(64);
  }
  fail("slice %d did not scrub every set in %llu cycles", slice, (unsigned long long)limit);
  return false;
}

uint64_t scrub_pass_limit(uint32_t interval) { return uint64_t(kSets + 1) * (interval + kScrubStepSlack) + 2000; }

int log_field(uint32_t value, unsigned lsb, unsigned width) { return int(DORL_FIELD(value, lsb, width)); }

// a read with a partition that allocates nothing, so memory traffic shows whether the line was held
bool held(Env& env, int port, uint64_t line) {
  const int before = reads_of(env, line);
  env.request(port, read_req(line, kNoWays));
  return reads_of(env, line) == before;
}

void no_ways_partition(Env& env) { env.set_mask(kNoWays, 0); }

uint32_t occupancy(Env& env, int slice, int part) { return must_read(env, occ_addr(slice, part), "SregOcc"); }

// one full-line write with a correctable error in one word, read back so the error is found
void corrected_write(Env& env, int port, uint64_t line, int part, int bits, bool poison = false) {
  wait_idle(env);
  Faults::get().arm(kFaultData, bits, slice_of(line), 1);
  env.request(port, write_req(env.rng, line, kAllBytes, poison, part));
  wait_idle(env);
  Faults::get().disarm();
}

void compare_ce_table(Env& env, int slice, const CeTable& table, const char* when) {
  for (uint32_t i = 0; i < kCeTableEntries; i++) {
    const uint32_t got = must_read(env, slice_addr(slice, uint16_t(DORL_SREG_CE_ENTRY(i))), "SregCeEntry");
    if (got != table.entry_reg(int(i))) {
      fail("%s: slice %d SregCeEntry[%u] is %08x, the model has %08x", when, slice, i, got, table.entry_reg(int(i)));
    }
  }
  const uint32_t info = must_read(env, slice_addr(slice, DORL_SREG_CE_TABLE_INFO), "SregCeTableInfo");
  if (info != table.info_reg()) fail("%s: slice %d SregCeTableInfo is %08x, the model has %08x", when, slice, info, table.info_reg());
}

// the way of the valid table entry for a set, which names where the corrected word was found
int ce_way(Env& env, int slice, int set) {
  for (uint32_t i = 0; i < kCeTableEntries; i++) {
    const uint32_t entry = must_read(env, slice_addr(slice, uint16_t(DORL_SREG_CE_ENTRY(i))), "SregCeEntry");
    if ((entry & DORL_CE_VALID) && log_field(entry, DORL_CE_SET_LSB, DORL_CE_SET_W) == set) {
      return log_field(entry, DORL_CE_WAY_LSB, DORL_CE_WAY_W);
    }
  }
  fail("no SregCeEntry of slice %d names set %d after a corrected read", slice, set);
  return 0;
}

std::string reset_outputs_wrong(Env& env, bool in_reset) {
  Vdorl_top* top = env.top;
  std::string wrong;
  auto check = [&](uint64_t value, const char* name) {
    if (value) wrong += strf(" %s=%llx", name, (unsigned long long)value);
  };
#ifdef DORL_VARIANT_RING
  check(top->ring_req_crd_o, "ring_req_crd_o");
  check(top->ring_rsp_valid_o, "ring_rsp_valid_o");
#endif
#ifdef DORL_VARIANT_AXI
  check(top->sub_awready_o, "sub_awready_o");
  check(top->sub_wready_o, "sub_wready_o");
  check(top->sub_arready_o, "sub_arready_o");
  check(top->sub_rvalid_o, "sub_rvalid_o");
  check(top->sub_bvalid_o, "sub_bvalid_o");
#endif
  check(top->mem_awvalid_o, "mem_awvalid_o");
  check(top->mem_wvalid_o, "mem_wvalid_o");
  check(top->mem_arvalid_o, "mem_arvalid_o");
  check(top->notice_valid_o, "notice_valid_o");
  check(top->irq_ce_o, "irq_ce_o");
  check(top->irq_ue_o, "irq_ue_o");
  check(top->irq_link_o, "irq_link_o");
  check(top->irq_maint_o, "irq_maint_o");
  if (in_reset) {
    check(top->mem_rready_o, "mem_rready_o");
    check(top->mem_bready_o, "mem_bready_o");
    check(top->apb_pready_o, "apb_pready_o");
    check(top->apb_pslverr_o, "apb_pslverr_o");
    check(top->apb_prdata_o, "apb_prdata_o");
  }
  return wrong;
}

}  // namespace

// polls for the end of the running operation, checks and clears its done bit, returns the cycles until busy cleared or -1
int64_t maint_wait(Env& env, uint64_t limit, bool expect_error) {
  const uint64_t start = g_now;
  uint32_t status = 0;
  bool error = false;
  do {
    status = env.apb_read(DORL_REG_MAINT_STATUS, &error);
    if (error) {
      fail("RegMaintStatus read answered with pslverr");
      return -1;
    }
  } while ((status & DORL_MAINT_BUSY) && g_now - start < limit && !g_stop);
  if (status & DORL_MAINT_BUSY) {
    fail("maintenance still busy %llu cycles after it started", (unsigned long long)(g_now - start));
    return -1;
  }
  const int64_t taken = int64_t(g_now - start);
  if (!(status & DORL_MAINT_DONE)) fail("RegMaintStatus %08x at the end of an operation, done not set", status);
  if (bool(status & DORL_MAINT_ERROR) != expect_error) {
    fail("RegMaintStatus %08x, error expected %d", status, expect_error);
  }
  if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_MAINT)) fail("maintenance interrupt status not set at done");
  const bool enabled = env.apb_read(kRegIrqEnable) & DORL_IRQ_MAINT;
  env.run(2);
  if (bool(env.top->irq_maint_o) != enabled) {
    fail("irq_maint_o is %d with the maintenance interrupt pending and %s", int(env.top->irq_maint_o),
         enabled ? "enabled" : "disabled");
  }
  must_write(env, DORL_REG_MAINT_STATUS, DORL_MAINT_DONE | DORL_MAINT_ERROR, "RegMaintStatus");
  must_write(env, kRegIrqStatus, DORL_IRQ_MAINT, "RegIrqStatus");
  env.run(2);
  if (env.top->irq_maint_o) fail("irq_maint_o still high after its status bit was cleared");
  return taken;
}

// polls SregRetireCount of a slice until it reaches the expected count
bool wait_retired(Env& env, int slice, uint32_t expected, uint64_t since, uint64_t limit) {
  const uint16_t addr = slice_addr(slice, DORL_SREG_RETIRE_COUNT);
  uint32_t count = 0;
  do {
    count = must_read(env, addr, "SregRetireCount");
  } while (count < expected && g_now < since + limit && !g_stop);
  if (count == expected) return true;
  fail("slice %d SregRetireCount is %u after %llu cycles, expected %u", slice, count, (unsigned long long)(g_now - since),
       expected);
  return false;
}

// a write to any other slice register leaves the corrected-error counts alone
void check_counter_writes(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const uint64_t line = fresh_line(slice, int(rng.below(kSets)));
  corrected_write(env, 0, line, 0, 1);
  expect_poison(env.request(1, read_req(line)), false, "read of a line with a 1-bit error");
  wait_idle(env);
  const uint32_t counted = env.slice_reg(slice, kSregDataCeCount);
  if (counted == 0) {
    fail("slice %d SregDataCeCount is 0 after a corrected read", slice);
    return;
  }

  std::vector<uint16_t> writable;
  for (uint16_t offset = 0; offset <= kSregMarkerCount; offset += 4) writable.push_back(offset);
  for (int part : {0, 17, 63}) writable.push_back(uint16_t(kSregOccBase + 4 * part));
  for (int target = 0; target < kSlices; target++) {
    for (uint16_t offset : writable) {
      if (target == slice && offset == kSregDataCeCount) continue;
      env.apb_write(slice_addr(target, offset), 0xFFFFFFFFu);
      const uint32_t now = env.slice_reg(slice, kSregDataCeCount);
      if (now != counted) {
        fail("slice %d SregDataCeCount went from %u to %u on a write to slice %d offset %03x", slice, counted, now,
             target, offset);
        return;
      }
    }
  }
  env.apb_write(slice_addr(slice, kSregDataCeCount), 0);
  if (env.slice_reg(slice, kSregDataCeCount) != 0) fail("SregDataCeCount not cleared by a write to it");
  for (int target = 0; target < kSlices; target++) {
    for (uint16_t offset = 0; offset <= kSregTagUeCount; offset += 4) env.apb_write(slice_addr(target, offset), 0);
  }
  env.apb_write(kRegIrqStatus, DORL_IRQ_CE | DORL_IRQ_UE);
}

// a read miss of a marked line returns poison and installs nothing
void test_marker_read_miss(Env& env) {
  Rng& rng = env.rng;
  const int part = 11;
  no_ways_partition(env);
  for (int round = 0; round < 4; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    const uint64_t line = fresh_line(slice, set);
    env.request(round & 3, write_req(rng, line, kAllBytes, false, part));
    wait_idle(env);
    env.memory->err_write = 1.0;
    expect_status(env.request((round + 1) & 3, op_req(Op::CleanInv, line, part)), Status::Ok, "clean-invalidate");
    wait_idle(env);
    env.memory->err_write = 0;
    const uint32_t markers = env.slice_reg(slice, kSregMarkerCount);
    if (DORL_FIELD(markers, DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W) == 0) {
      fail("no marker after the write-back of %012llx failed (SregMarkerCount %08x)", (unsigned long long)line, markers);
      continue;
    }

    const uint32_t occ_before = occupancy(env, slice, part);
    const Done miss = env.request((round + 2) & 3, read_req(line, part));
    expect_poison(miss, true, "read miss of a marked line");
    const uint32_t occ_after = occupancy(env, slice, part);
    if (occ_after != occ_before) {
      fail("read miss of marked line %012llx changed partition %d occupancy in slice %d from %u to %u",
           (unsigned long long)line, part, slice, occ_before, occ_after);
    }

    // the line is still out of the cache, and a full write then allocates without poison
    expect_poison(env.request((round + 3) & 3, read_req(line, kNoWays)), true, "second read of a marked line");
    env.request(round & 3, write_req(rng, line, kAllBytes, false, part));
    expect_poison(env.request((round + 1) & 3, read_req(line, part)), false, "full write over a marked line");
  }
}

// outputs take their reset values as rst_ni falls, before any clock edge, and hold them until initialization ends
void test_reset_outputs(Env& env) {
  Rng& rng = env.rng;
  random_pool(env);
  traffic_on(env, &g_pool);
  env.apb_write(kRegIrqEnable, DORL_IRQ_CE | DORL_IRQ_UE | DORL_IRQ_LINK);
  for (int round = 0; round < 3; round++) {
    env.run(300 + rng.below(300));
    env.top->rst_ni = 0;
    env.top->eval();
    std::string wrong = reset_outputs_wrong(env, true);
    if (!wrong.empty()) fail("as rst_ni fell at cycle %llu, before a clock edge:%s", (unsigned long long)g_now, wrong.c_str());

    env.reset_block(1);
    env.in_reset = true;
    for (int i = 0; i < 4 + round && !g_stop; i++) {
      env.step();
      wrong = reset_outputs_wrong(env, true);
      if (!wrong.empty()) fail("cycle %llu with rst_ni low:%s", (unsigned long long)g_now, wrong.c_str());
    }
    env.in_reset = false;
    env.t_release = g_now;
    env.last_progress = g_now;
    for (int i = 0; i < 16 && !g_stop; i++) {
      env.step();
      wrong = reset_outputs_wrong(env, false);
      if (!wrong.empty()) fail("cycle %d after the release of rst_ni:%s", i + 1, wrong.c_str());
    }
    env.wait_init();
    configure(env);
    env.apb_write(kRegIrqEnable, DORL_IRQ_CE | DORL_IRQ_UE | DORL_IRQ_LINK);
  }
  env.traffic_off();
  wait_idle(env);
  for (int port = 0; port < kPorts; port++) {
    const uint64_t line = fresh_line(rng);
    env.request(port, write_req(rng, line));
    env.request((port + 1) % kPorts, read_req(line));
  }
}

// a partition flush racing stashes into the flushed partition and the same set
void test_partition_flush_stash(Env& env) {
  Rng& rng = env.rng;
  const int part = 3;
  const int other = 4;
  const uint32_t half = (1u << (kWays / 2)) - 1;
  no_ways_partition(env);
  env.set_mask(part, half);
  env.set_mask(other, half << (kWays / 2));
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  // every line the partition ever wrote may be flushed, so the model is told about all of them
  std::vector<uint64_t> owned;
  for (uint32_t op : {DORL_MAINT_CLEAN_INV, DORL_MAINT_INV}) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    std::vector<uint64_t> written;
    std::vector<uint64_t> kept;
    for (int i = 0; i < 4; i++) written.push_back(fresh_line(slice, set));
    for (int i = 0; i < 8; i++) written.push_back(fresh_line(rng));
    for (int i = 0; i < 3; i++) kept.push_back(fresh_line(slice, set));
    for (uint64_t line : written) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, part));
    owned.insert(owned.end(), written.begin(), written.end());
    for (uint64_t line : kept) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, other));
    wait_idle(env);
    const uint32_t other_occ = occupancy(env, slice, other);

    // stashes to the flushed set around the command, some admitted before its step and some after
    std::vector<uint64_t> racing;
    std::vector<Req> racing_reqs;
    for (int i = 0; i < 6; i++) {
      racing.push_back(fresh_line(slice, set));
      racing_reqs.push_back(stash_req(rng, racing.back(), part, i));
    }
    int done = 0;
    for (int i = 0; i < 2; i++) env.offer(i, racing_reqs[size_t(i)], [&](const Done&) { done++; });
    MaintCmd cmd;
    cmd.op = op;
    cmd.scope = DORL_MAINT_PART;
    cmd.part = part;
    const bool started = maint_start(env, cmd);
    std::vector<uint64_t> covered = owned;
    covered.insert(covered.end(), racing.begin(), racing.end());
    const uint64_t model_id = env.model.maint_begin(model_op(op), {}, covered);
    for (int i = 2; i < 6; i++) {
      env.offer(i & 3, racing_reqs[size_t(i)], [&](const Done&) { done++; });
      env.run(rng.below(40));
    }

    // the invalidate selects by owner, so lines left outside a mask shrunk during the sweep go as well
    if (op == DORL_MAINT_INV) {
      env.set_mask(part, 0x3);
      env.set_limit(part, 8);
    }
    if (started && maint_busy(env)) {
      MaintCmd second = cmd;
      second.part = other;
      if (env.apb_write(DORL_REG_MAINT_CMD, DORL_MAINT_CMD(second.op, second.scope))) {
        fail("a second maintenance command was accepted while one was running");
      }
    }
    env.wait_until([&] { return done == 6; }, 20000);
    const int64_t taken = started ? maint_wait(env, kSweepLimit) : -1;
    env.model.maint_end(model_id);
    if (taken < 0) fail("partition %s of partition %d did not complete", op == DORL_MAINT_INV ? "invalidate" : "flush", part);
    wait_idle(env);

    // lines written before the command are gone, racing stashes are held or flushed, and the neighbour keeps its lines
    const uint32_t part_occ = occupancy(env, slice, part);
    if (occupancy(env, slice, other) != other_occ) fail("partition %d occupancy changed by the flush of %d", other, part);
    for (uint64_t line : owned) {
      if (held(env, int(line & 3), line)) fail("line %012llx of partition %d still held after its flush", (unsigned long long)line, part);
    }
    uint32_t racing_held = 0;
    for (size_t i = 0; i < racing.size(); i++) {
      LineData expected;
      bool poison = false;
      const bool exact = env.model.settled_value(racing[i], expected, poison);
      const int before = reads_of(env, racing[i]);
      const Done read = env.request(int(i & 3), read_req(racing[i], kNoWays));
      const bool hit = reads_of(env, racing[i]) == before;
      racing_held += hit;
      if (hit && std::memcmp(read.data.data(), racing_reqs[i].data.data(), kLineBytes) != 0) {
        fail("racing stash %012llx held after the flush without its data", (unsigned long long)racing[i]);
      }
      if (op == DORL_MAINT_CLEAN_INV && exact && read.data != expected) {
        fail("racing stash %012llx lost its data in a partition flush", (unsigned long long)racing[i]);
      }
    }
    if (racing_held != part_occ) {
      fail("partition %d occupancy in slice %d is %u after the flush, but %u racing stashes are held", part, slice,
           part_occ, racing_held);
    }
    for (uint64_t line : kept) {
      if (!held(env, int(line & 3), line)) fail("line %012llx of partition %d lost in the flush of %d", (unsigned long long)line, other, part);
    }

    // a stash after the command stays
    env.set_mask(part, half);
    env.set_limit(part, DORL_CAP_LIMIT_RESET);
    const uint64_t later = fresh_line(slice, set);
    env.request(0, stash_req(rng, later, part, 9));
    if (!held(env, 1, later)) fail("stash after the flush was not held");
    owned.insert(owned.end(), racing.begin(), racing.end());
    owned.push_back(later);
  }
}

namespace {

struct HotWait {
  uint64_t longest = 0;
  uint64_t sent_at = 0;
  uint64_t reads = 0;
};

constexpr size_t kTimedReadsOutstanding = 3;

// each of ports 0 and 1 offers a read of one of the lines on half of the cycles, and its wait is kept
void offer_timed_reads(Env& env, const std::vector<uint64_t>& lines, int part, const std::shared_ptr<HotWait>& wait) {
  for (int port = 0; port < 2; port++) {
    if (env.ports[port]->pending() >= kTimedReadsOutstanding || !env.rng.chance(0.5)) continue;
    const uint64_t offered = g_now;
    env.offer(port, read_req(lines[env.rng.below(uint32_t(lines.size()))], part), [wait, offered](const Done& answer) {
      wait->reads++;
      if (answer.t_done - offered > wait->longest) {
        wait->longest = answer.t_done - offered;
        wait->sent_at = offered;
      }
    });
  }
}

// Ports 0 and 1 read the hot lines with few reads outstanding, so a read waits in the slice and not in the
// driver. With scrub on the run lasts one pass, which steps through the hot set once.
HotWait hot_set_waits(Env& env, const std::vector<uint64_t>& lines, int part, bool scrub, uint64_t cycles) {
  auto wait = std::make_shared<HotWait>();
  bool done = false;
  uint64_t before = 0;
  uint32_t resumed = 0;
  const int slice = slice_of(lines[0]);
  const uint64_t start = g_now;
  if (scrub) {
    before = must_read(env, slice_addr(slice, DORL_SREG_SCRUB_PASSES), "SregScrubPasses");
    resumed = must_read(env, slice_addr(slice, DORL_SREG_SCRUB_POS), "SregScrubPos");
    if (!scrub_on(env, 0)) return *wait;
  }
  uint64_t polled = g_now;
  while (!done && !g_stop) {
    offer_timed_reads(env, lines, part, wait);
    env.step();
    if (!scrub) {
      done = g_now - start >= cycles;
    } else if (g_now - polled >= 256) {
      polled = g_now;
      const uint32_t passes = env.apb_read(slice_addr(slice, DORL_SREG_SCRUB_PASSES));
      const uint32_t position = env.apb_read(slice_addr(slice, DORL_SREG_SCRUB_POS));
      done = passes >= before + 2 || (passes == before + 1 && position > resumed);
      if (!done && g_now - start > scrub_pass_limit(0) + 20000) {
        fail("slice %d did not scrub every set in %llu cycles under hot set reads", slice,
             (unsigned long long)(g_now - start));
        done = true;
      }
    }
  }
  if (scrub) scrub_off(env);
  wait_idle(env);
  return *wait;
}

}  // namespace

// a partition flush and a scrub pass complete while two ports keep reading one set, and the scrub step's
// hold on a full set is timed against the same reads without scrub
void test_hot_set_sweep(Env& env) {
  Rng& rng = env.rng;
  const int part = 5;
  const int hot_part = 6;
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  no_ways_partition(env);
  env.set_mask(part, 0x0003);
  env.set_mask(hot_part, 0x000C);
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  std::vector<uint64_t> owned;
  for (int i = 0; i < 2; i++) owned.push_back(fresh_line(slice, set));
  for (int i = 0; i < 6; i++) owned.push_back(fresh_line(rng));
  for (uint64_t line : owned) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, part));
  AddrPool hot;
  for (int i = 0; i < 2; i++) hot.lines.push_back(fresh_line(slice, set));
  for (uint64_t line : hot.lines) env.request(0, write_req(rng, line, kAllBytes, false, hot_part));
  wait_idle(env);

  // ports 0 and 1 keep the set busy with hits
  traffic_on(env, &hot);
  for (int port = 0; port < kPorts; port++) {
    env.traffic[port].enabled = port < 2;
    fill_mix(env.traffic[port], 1.0, 0, 0, 0, 0, 0, 0);
    env.traffic[port].load = 1.0;
    env.traffic[port].part_fixed = hot_part;
    env.traffic[port].malformed = 0;
  }
  env.run(200);
  uint64_t completed[2] = {env.ports[0]->completed, env.ports[1]->completed};

  const uint32_t interval = 0;
  const bool scrubbing = scrub_on(env, interval);
  MaintCmd cmd;
  cmd.scope = DORL_MAINT_PART;
  cmd.part = part;
  const int64_t taken = maint_run(env, cmd, {}, owned);
  if (taken < 0) fail("partition flush under a hot set did not complete");
  if (scrubbing) scrub_pass(env, slice, scrub_pass_limit(interval) + 20000);
  scrub_off(env);
  for (int port = 0; port < 2; port++) {
    if (env.ports[port]->completed - completed[port] < 100) {
      fail("port %d completed only %llu reads of the hot set during the sweeps", port,
           (unsigned long long)(env.ports[port]->completed - completed[port]));
    }
  }
  env.traffic_off();
  wait_idle(env);
  for (uint64_t line : owned) {
    if (held(env, 2, line)) fail("line %012llx of the flushed partition still held", (unsigned long long)line);
  }
  for (uint64_t line : hot.lines) {
    if (!held(env, 3, line)) fail("hot line %012llx lost in the sweeps", (unsigned long long)line);
  }

  // fill the hot set and compare the longest read wait with and without scrub
  env.set_mask(hot_part, (1u << kWays) - 1);
  while (int(hot.lines.size()) < kWays) {
    const uint64_t line = fresh_line(slice, set);
    env.request(int(line & 3), write_req(rng, line, kAllBytes, false, hot_part));
    hot.lines.push_back(line);
  }
  wait_idle(env);
  const uint32_t filled = occupancy(env, slice, hot_part);
  if (filled != uint32_t(kWays)) {
    fail("the hot set holds %u lines of partition %d after %d writes, so the step is not timed on a full set", filled,
         hot_part, kWays);
    return;
  }
  const uint64_t start = g_now;
  const HotWait scrubbed = hot_set_waits(env, hot.lines, hot_part, true, 0);
  const HotWait quiet = hot_set_waits(env, hot.lines, hot_part, false, g_now - start);
  const uint64_t added = scrubbed.longest > quiet.longest ? scrubbed.longest - quiet.longest : 0;
  std::printf("hot set reads: longest wait %llu cycles with scrub (%llu reads), %llu without (%llu reads), %llu "
              "added by the scrub step of a full set\n",
              (unsigned long long)scrubbed.longest, (unsigned long long)scrubbed.reads,
              (unsigned long long)quiet.longest, (unsigned long long)quiet.reads, (unsigned long long)added);
  if (added > kSetStepHoldLimit) {
    fail("scrub adds %llu cycles to a read of its full set (read sent at cycle %llu), above the %llu cycles a set "
         "step without errors may hold it", (unsigned long long)added, (unsigned long long)scrubbed.sent_at,
         (unsigned long long)kSetStepHoldLimit);
  }
}

namespace {

// ports 0 and 1 read the set with few reads outstanding, while partition cleans run one after another or, with no
// cleans, for a fixed time
HotWait sweep_waits(Env& env, const std::vector<uint64_t>& lines, int part, int cleans, uint64_t cycles) {
  auto wait = std::make_shared<HotWait>();
  MaintCmd cmd;
  cmd.op = DORL_MAINT_CLEAN;
  cmd.part = part;
  const uint64_t start = g_now;
  uint64_t polled = g_now;
  uint64_t model_id = 0;
  int started = 0;
  bool running = false;
  while (!g_stop) {
    if (cleans > 0 && !running) {
      if (started == cleans || !maint_start(env, cmd)) break;
      model_id = env.model.maint_begin(Op::Clean, lines, {});
      running = true;
      started++;
    }

    offer_timed_reads(env, lines, part, wait);
    env.step();

    if (cleans == 0) {
      if (g_now - start >= cycles) break;
    } else if (g_now - polled >= 64) {
      polled = g_now;
      if (!maint_busy(env)) {
        if (maint_wait(env, kSweepLimit) < 0) break;
        env.model.maint_end(model_id);
        running = false;
      } else if (g_now - start > uint64_t(cleans) * kSweepLimit) {
        fail("%d partition cleans under reads of a full set not done in %llu cycles", cleans,
             (unsigned long long)(g_now - start));
        break;
      }
    }
  }
  if (running) env.model.maint_end(model_id);
  wait_idle(env);
  return *wait;
}

}  // namespace

// partition sweeps over four neighbouring full sets of clean lines, timed alone against sweeps that cover nothing,
// and the longest wait of reads of those sets during cleans against the same reads without them
void test_maint_step_hold(Env& env) {
  constexpr int kFullSets = 4;
  Rng& rng = env.rng;
  const int part = 12;
  const int empty = 13;
  const int slice = int(rng.below(kSlices));
  const int first_set = int(rng.below(kSets - kFullSets + 1));
  const uint32_t full = uint32_t(kFullSets * kWays);
  no_ways_partition(env);
  env.set_mask(part, (1u << kWays) - 1);
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  // read misses fill the sets with clean lines, so the slots of the sweep stream them at once
  std::vector<uint64_t> lines;
  auto fill_sets = [&] {
    lines.clear();
    for (int set = first_set; set < first_set + kFullSets; set++) {
      for (int way = 0; way < kWays; way++) {
        lines.push_back(fresh_line(slice, set));
        env.request(way & 3, read_req(lines.back(), part));
      }
    }
    wait_idle(env);
    const uint32_t filled = occupancy(env, slice, part);
    if (filled != full) {
      fail("sets %d to %d of slice %d hold %u lines of partition %d after %u read misses, so no step is timed on a "
           "full set", first_set, first_set + kFullSets - 1, slice, filled, part, full);
    }
    return filled == full;
  };
  if (!fill_sets()) return;

  // sweeps alone, each over nothing and then over the full sets, whose four steps are open together
  const uint64_t stream_hold = kStepFixedCycles + kStreamLineCycles * full;
  const uint64_t sweep_bound = kEmptySweepLimit + stream_hold;
  uint64_t longest_added = 0;
  for (uint32_t op : {DORL_MAINT_CLEAN, DORL_MAINT_CLEAN, DORL_MAINT_CLEAN_INV}) {
    MaintCmd cmd;
    cmd.op = op;
    cmd.part = empty;
    const int64_t bare = maint_run(env, cmd, {}, {});
    cmd.part = part;
    const int64_t covered = maint_run(env, cmd, lines, {});
    if (bare < 0 || covered < 0) return;
    const uint64_t added = covered > bare ? uint64_t(covered - bare) : 0;
    std::printf("partition %s: %lld cycles over no line, %lld over %u clean lines in %d full sets, %llu added\n",
                op == DORL_MAINT_CLEAN ? "clean" : "clean-invalidate", (long long)bare, (long long)covered, full,
                kFullSets, (unsigned long long)added);
    if (uint64_t(covered) > sweep_bound) {
      fail("partition sweep over %u clean lines took %lld cycles, at most %llu allowed", full, (long long)covered,
           (unsigned long long)sweep_bound);
    }
    longest_added = std::max(longest_added, added);
    if (op == DORL_MAINT_CLEAN_INV) {
      wait_idle(env);
      const uint32_t left = occupancy(env, slice, part);
      if (left != 0) fail("slice %d holds %u lines of partition %d after its clean-invalidate", slice, left, part);
      if (!fill_sets()) return;
    }
  }
  if (longest_added > stream_hold + kPollSlack) {
    fail("%u covered lines add %llu cycles to a partition sweep, above %llu", full, (unsigned long long)longest_added,
         (unsigned long long)stream_hold);
  }

  // reads of the sets with and without cleans
  const uint64_t start = g_now;
  const HotWait swept = sweep_waits(env, lines, part, 3, 0);
  const HotWait quiet = sweep_waits(env, lines, part, 0, g_now - start);
  const uint64_t added = swept.longest > quiet.longest ? swept.longest - quiet.longest : 0;
  std::printf("full set reads: longest wait %llu cycles during partition cleans (%llu reads), %llu without (%llu "
              "reads), %llu added by a step\n",
              (unsigned long long)swept.longest, (unsigned long long)swept.reads, (unsigned long long)quiet.longest,
              (unsigned long long)quiet.reads, (unsigned long long)added);
  if (swept.reads == 0 || quiet.reads == 0) fail("no read of the full sets completed, so no wait was measured");
  // the reads of the four sets are other traffic for the steps of the other three
  const uint64_t read_bound = stream_hold + kOtherTrafficLineCycles * full;
  if (added > read_bound) {
    fail("a partition clean adds %llu cycles to a read of a full set (read sent at cycle %llu), above the %llu "
         "cycles its step may hold the set", (unsigned long long)added, (unsigned long long)swept.sent_at,
         (unsigned long long)read_bound);
  }
  for (uint64_t line : lines) {
    if (!held(env, int(line & 3), line)) fail("line %012llx lost in the partition cleans", (unsigned long long)line);
  }
}

namespace {

void expect_memory(Env& env, uint64_t line, const Req& written, bool poison, const char* what);

struct AloneWait {
  uint64_t longest = 0;
  uint64_t shortest = UINT64_MAX;
  uint64_t sent_at = 0;
  uint64_t reads = 0;
};

// Port 0 reads the set with one read outstanding, so each read waits for the step and never for another read.
// A read is offered as soon as the last one answered, which leaves no window in which a step could pass unseen.
AloneWait alone_reads(Env& env, const std::vector<Req>& lines, int part, uint64_t delay,
                      const std::function<bool()>& done) {
  auto wait = std::make_shared<AloneWait>();
  auto busy = std::make_shared<bool>(false);
  const uint64_t first = g_now + delay;
  size_t next = 0;
  while (!g_stop && !done()) {
    if (!*busy && g_now >= first) {
      const Req& line = lines[next++ % lines.size()];
      *busy = true;
      env.offer(0, read_req(line.line, part), [wait, busy, &line](const Done& answer) {
        *busy = false;
        const uint64_t latency = answer.t_first - answer.t_issue;
        wait->reads++;
        wait->shortest = std::min(wait->shortest, latency);
        if (latency > wait->longest) {
          wait->longest = latency;
          wait->sent_at = answer.t_issue;
        }
        if (answer.status != Status::Ok || answer.poison || answer.data != line.data) {
          fail("read of line %012llx sent at cycle %llu returned status %d poison %d data %s, expected status 0 poison "
               "0 data %s", (unsigned long long)line.line, (unsigned long long)answer.t_issue, int(answer.status),
               answer.poison, hex_line(answer.data.data(), kAllBytes).c_str(),
               hex_line(line.data.data(), kAllBytes).c_str());
        }
      });
    }
    env.step();
  }
  if (!env.wait_until([&] { return !*busy; }, kDrainLimit)) fail("the last read of the set was not answered");
  return *wait;
}

}  // namespace

// one full set of one slice is the only set that a partition clean covers, and the longest wait of a read of the set
// during the clean is timed against the same reads without it
void test_maint_step_alone(Env& env) {
  constexpr int kDirtyLines = 4;
  constexpr int kCleans = 8;
  constexpr uint64_t kPhaseStep = 2;
  Rng& rng = env.rng;
  const int part = 15;
  const int slice = int(rng.below(kSlices));
  const int set = kSweepLead + int(rng.below(kSets - kSweepLead));
  env.set_mask(part, (1u << kWays) - 1);
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  // full writes leave dirty lines and read misses clean ones, in random ways of the set
  std::vector<Req> lines;
  std::vector<bool> dirty(kWays, false);
  while (std::count(dirty.begin(), dirty.end(), true) < kDirtyLines) dirty[rng.below(kWays)] = true;
  for (int way = 0; way < kWays; way++) {
    const uint64_t line = fresh_line(slice, set);
    lines.push_back(dirty[way] ? write_req(rng, line, kAllBytes, false, part) : read_req(line, part));
    env.request(way & 3, lines.back());
    if (!dirty[way]) lines.back().data = env.mem.current(line).data;
  }
  wait_idle(env);
  for (int other = 0; other < kSlices; other++) {
    const uint32_t owned = occupancy(env, other, part);
    const uint32_t want = other == slice ? uint32_t(kWays) : 0;
    if (owned != want) {
      fail("slice %d holds %u lines of partition %d after the fill, expected %u, so the clean does not cover exactly "
           "one full set", other, owned, part, want);
      return;
    }
  }
  std::vector<uint64_t> addresses;
  for (const Req& line : lines) addresses.push_back(line.line);

  // reads without a step
  const uint64_t start = g_now;
  const AloneWait quiet = alone_reads(env, lines, part, 0, [&] { return g_now - start >= 4 * uint64_t(kSets); });

  // Reads during cleans, with the dirty lines written again before each. The first read of each clean starts a
  // few cycles later than in the last, so the step meets the reads at another phase each time.
  AloneWait swept;
  for (int round = 0; round < kCleans && !g_stop; round++) {
    std::vector<int> written(kWays);
    for (int way = 0; way < kWays; way++) {
      if (dirty[way]) {
        const uint64_t line = lines[way].line;
        lines[way] = write_req(rng, line, kAllBytes, false, part);
        env.request(1, lines[way]);
      }
      written[way] = writes_of(env, lines[way].line);
    }
    wait_idle(env);

    MaintCmd cmd;
    cmd.op = DORL_MAINT_CLEAN;
    cmd.part = part;
    const uint64_t command_at = g_now;
    if (!maint_start(env, cmd)) return;
    const uint64_t model_id = env.model.maint_begin(Op::Clean, addresses, {});
    const AloneWait round_wait = alone_reads(env, lines, part, kPhaseStep * round, [&] {
      return env.top->irq_maint_o || g_now - command_at > kSweepLimit;
    });
    const uint64_t sweep_cycles = g_now - command_at;
    const int64_t taken = maint_wait(env, kSweepLimit);
    env.model.maint_end(model_id);
    if (taken < 0) return;
    std::printf("partition clean %d: done %llu cycles after the command, longest read %llu cycles (%llu reads)\n",
                round + 1, (unsigned long long)sweep_cycles, (unsigned long long)round_wait.longest,
                (unsigned long long)round_wait.reads);
    if (round_wait.longest > swept.longest) {
      swept.longest = round_wait.longest;
      swept.sent_at = round_wait.sent_at;
    }
    swept.reads += round_wait.reads;
    wait_idle(env);

    // each dirty line written back once with its data, and no clean line written
    for (int way = 0; way < kWays; way++) {
      const int writes = writes_of(env, lines[way].line) - written[way];
      if (writes != (dirty[way] ? 1 : 0)) {
        fail("partition clean %d wrote %s line %012llx to memory %d times, expected %d", round + 1,
             dirty[way] ? "dirty" : "clean", (unsigned long long)lines[way].line, writes, dirty[way] ? 1 : 0);
      }
      if (dirty[way]) expect_memory(env, lines[way].line, lines[way], false, "partition clean of a dirty line");
    }
    if (occupancy(env, slice, part) != uint32_t(kWays)) {
      fail("slice %d holds %u lines of partition %d after clean %d, expected %d", slice, occupancy(env, slice, part),
           part, round + 1, kWays);
    }
  }

  // the cleaned lines are kept clean, so a last clean writes nothing
  std::vector<int> written;
  for (const Req& line : lines) written.push_back(writes_of(env, line.line));
  MaintCmd cmd;
  cmd.op = DORL_MAINT_CLEAN;
  cmd.part = part;
  if (maint_run(env, cmd, addresses, {}) < 0) return;
  wait_idle(env);
  for (int way = 0; way < kWays; way++) {
    if (writes_of(env, lines[way].line) != written[way]) {
      fail("line %012llx written to memory again by a clean after it was cleaned", (unsigned long long)lines[way].line);
    }
    if (!held(env, way & 3, lines[way].line)) fail("line %012llx not held after the cleans", (unsigned long long)lines[way].line);
  }

  const uint64_t bound = kStepFixedCycles + kStreamLineCycles * kWays;
  const uint64_t added = swept.longest > quiet.longest ? swept.longest - quiet.longest : 0;
  std::printf("full set reads: unloaded %llu to %llu cycles (%llu reads), longest %llu cycles during %d partition "
              "cleans (%llu reads), %llu added by the step of a full set alone\n",
              (unsigned long long)quiet.shortest, (unsigned long long)quiet.longest, (unsigned long long)quiet.reads,
              (unsigned long long)swept.longest, kCleans, (unsigned long long)swept.reads, (unsigned long long)added);
  if (quiet.reads == 0 || swept.reads == 0) fail("no read of the set completed, so no wait was measured");
  // the step reads 32 words through the data array, so a read that met it waits far longer than this
  if (added < uint64_t(kWays)) {
    fail("the longest read during the cleans waited only %llu cycles beyond an unloaded read, so no read met the step",
         (unsigned long long)added);
  }
  if (added > bound) {
    fail("a partition clean whose only covered lines are one full set adds %llu cycles to a read of the set (read sent "
         "at cycle %llu), above the %llu cycles its step may hold the set", (unsigned long long)added,
         (unsigned long long)swept.sent_at, (unsigned long long)bound);
  }
}

namespace {

// the model's single value of a line, or memory's for a line that the model holds no value of
bool model_value(Env& env, uint64_t line, LineData& data, bool& poison) {
  if (env.model.settled_value(line, data, poison)) return true;
  const MemVersion memory = env.mem.current(line);
  data = memory.data;
  poison = memory.poison;
  return false;
}

// Port 0 reads the lines in turn with one read outstanding, as alone_reads does, and every answer is compared with
// the model's value of its line when it arrives.
AloneWait set_reads(Env& env, const std::vector<uint64_t>& lines, int part, uint64_t delay,
                    const std::function<bool()>& done) {
  auto wait = std::make_shared<AloneWait>();
  auto busy = std::make_shared<bool>(false);
  const uint64_t first = g_now + delay;
  size_t next = 0;
  while (!g_stop && !done()) {
    if (!*busy && g_now >= first) {
      const uint64_t line = lines[next++ % lines.size()];
      *busy = true;
      env.offer(0, read_req(line, part), [&env, wait, busy, line](const Done& answer) {
        *busy = false;
        const uint64_t latency = answer.t_first - answer.t_issue;
        wait->reads++;
        wait->shortest = std::min(wait->shortest, latency);
        if (latency > wait->longest) {
          wait->longest = latency;
          wait->sent_at = answer.t_issue;
        }
        LineData data{};
        bool poison = false;
        model_value(env, line, data, poison);
        if (answer.status != Status::Ok || answer.poison != poison || answer.data != data) {
          fail("read of line %012llx sent at cycle %llu returned status %d poison %d data %s, the model has poison %d "
               "data %s", (unsigned long long)line, (unsigned long long)answer.t_issue, int(answer.status),
               answer.poison, hex_line(answer.data.data(), kAllBytes).c_str(), poison,
               hex_line(data.data(), kAllBytes).c_str());
        }
      });
    }
    env.step();
  }
  if (!env.wait_until([&] { return !*busy; }, kDrainLimit)) fail("the last read of the set was not answered");
  return *wait;
}

bool only_set_of_part(Env& env, int slice, int part, const char* when) {
  bool ok = true;
  for (int other = 0; other < kSlices; other++) {
    const uint32_t owned = occupancy(env, other, part);
    const uint32_t want = other == slice ? uint32_t(kWays) : 0;
    if (owned != want) {
      fail("slice %d holds %u lines of partition %d %s, expected %u, so the step does not cover exactly one full set",
           other, owned, part, when, want);
      ok = false;
    }
  }
  return ok;
}

// Every way of one set holds a dirty line of one partition, and each round writes all of them again and runs one
// operation of the scope whose only covered lines they are. A clean is timed by hits of the lines. The lines that
// a clean-invalidate removes would miss behind their own write-backs, so it is timed by reads of absent lines of the
// set by a partition without ways, which miss and allocate nothing.
void full_dirty_set(Env& env, uint32_t scope, const std::vector<uint32_t>& ops) {
  constexpr int kAbsentLines = 4;
  Rng& rng = env.rng;
  const int part = 17;
  const int slice = int(rng.below(kSlices));
  const int set = kSweepLead + int(rng.below(kSets - kSweepLead));
  const char* scope_name = scope == DORL_MAINT_RANGE ? "range" : "partition";
  no_ways_partition(env);
  env.set_mask(part, (1u << kWays) - 1);
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  // full-line writes allocate without a fill and leave every way dirty
  std::vector<uint64_t> lines;
  for (int way = 0; way < kWays; way++) {
    lines.push_back(fresh_line(slice, set));
    env.request(way & 3, write_req(rng, lines.back(), kAllBytes, false, part));
  }
  std::vector<uint64_t> absent;
  for (int i = 0; i < kAbsentLines; i++) absent.push_back(fresh_line(slice, set));
  wait_idle(env);
  if (!only_set_of_part(env, slice, part, "after the fill")) return;

  // a range from the lowest to the highest of the lines covers exactly the set only while nothing else is cached
  if (scope == DORL_MAINT_RANGE) {
    uint32_t cached = 0;
    for (int other = 0; other < kSlices; other++) {
      for (int owner = 0; owner < kParts; owner++) cached += occupancy(env, other, owner);
    }
    if (cached != uint32_t(kWays)) {
      fail("the cache holds %u lines after the fill of one set, expected %d, so the range covers more than the set",
           cached, kWays);
      return;
    }
  }
  MaintCmd cmd;
  cmd.scope = scope;
  cmd.part = part;
  cmd.first = *std::min_element(lines.begin(), lines.end());
  cmd.last = *std::max_element(lines.begin(), lines.end());
  for (uint64_t line : absent) {
    if (line >= cmd.first && line <= cmd.last) fail("absent line %012llx lies inside the range", (unsigned long long)line);
  }

  // reads without a step
  const uint64_t clean_rounds = uint64_t(std::count(ops.begin(), ops.end(), DORL_MAINT_CLEAN));
  const uint64_t inv_rounds = uint64_t(std::count(ops.begin(), ops.end(), DORL_MAINT_CLEAN_INV));
  const bool timed_clean = clean_rounds > 0;
  const bool timed_inv = inv_rounds > 0;
  AloneWait quiet_hits;
  AloneWait quiet_misses;
  if (timed_clean) {
    const uint64_t start = g_now;
    quiet_hits = set_reads(env, lines, part, 0, [&] { return g_now - start >= 4 * uint64_t(kSets); });
  }
  if (timed_inv) {
    const uint64_t start = g_now;
    quiet_misses = set_reads(env, absent, kNoWays, 0, [&] { return g_now - start >= 4 * uint64_t(kSets); });
  }

  // The first read of each round starts later than in the last round of its kind, so that the rounds of a kind
  // spread the step over one unloaded read time.
  const uint64_t hit_phase = timed_clean ? (quiet_hits.longest + clean_rounds - 1) / clean_rounds : 0;
  const uint64_t miss_phase = timed_inv ? (quiet_misses.longest + inv_rounds - 1) / inv_rounds : 0;
  uint64_t hit_rounds_done = 0;
  uint64_t miss_rounds_done = 0;

  AloneWait swept_hits;
  AloneWait swept_misses;
  for (size_t round = 0; round < ops.size() && !g_stop; round++) {
    const uint32_t op = ops[round];
    const bool keeps = op == DORL_MAINT_CLEAN;
    const char* what = op_name(model_op(op));

    // all sixteen lines dirty with new data
    for (uint64_t line : lines) env.request(1, write_req(rng, line, kAllBytes, false, part));
    wait_idle(env);
    if (!only_set_of_part(env, slice, part, "before the step")) return;
    std::vector<int> written;
    for (uint64_t line : lines) written.push_back(writes_of(env, line));

    // step under reads
    const uint64_t delay = keeps ? hit_phase * hit_rounds_done++ : miss_phase * miss_rounds_done++;
    cmd.op = op;
    const uint64_t command_at = g_now;
    if (!maint_start(env, cmd)) return;
    const uint64_t model_id = env.model.maint_begin(model_op(op), lines, {});
    const AloneWait round_wait =
        set_reads(env, keeps ? lines : absent, keeps ? part : kNoWays, delay,
                  [&] { return env.top->irq_maint_o || g_now - command_at > kSweepLimit; });
    const uint64_t sweep_cycles = g_now - command_at;
    const int64_t taken = maint_wait(env, kSweepLimit);
    env.model.maint_end(model_id);
    if (taken < 0) return;
    std::printf("%s %s %zu: done %llu cycles after the command, reads from %llu cycles on, longest %s %llu cycles "
                "(%llu reads)\n", scope_name, what, round + 1, (unsigned long long)sweep_cycles,
                (unsigned long long)delay, keeps ? "hit" : "miss", (unsigned long long)round_wait.longest,
                (unsigned long long)round_wait.reads);
    AloneWait& swept = keeps ? swept_hits : swept_misses;
    if (round_wait.longest > swept.longest) {
      swept.longest = round_wait.longest;
      swept.sent_at = round_wait.sent_at;
    }
    swept.reads += round_wait.reads;
    wait_idle(env);

    // one write-back of each line with the model's value
    for (size_t i = 0; i < lines.size(); i++) {
      const int writes = writes_of(env, lines[i]) - written[i];
      if (writes != 1) {
        fail("%s %s %zu wrote dirty line %012llx to memory %d times, expected once", scope_name, what, round + 1,
             (unsigned long long)lines[i], writes);
      }
      LineData data{};
      bool poison = false;
      if (!model_value(env, lines[i], data, poison)) {
        fail("the model holds no single value of line %012llx after %s %zu", (unsigned long long)lines[i], what,
             round + 1);
        continue;
      }
      const MemVersion memory = env.mem.current(lines[i]);
      if (memory.data != data || memory.poison != poison) {
        fail("%s %s %zu left %s poison %d in memory for line %012llx, the model has %s poison %d", scope_name, what,
             round + 1, hex_line(memory.data.data(), kAllBytes).c_str(), memory.poison, (unsigned long long)lines[i],
             hex_line(data.data(), kAllBytes).c_str(), poison);
      }
    }
    const uint32_t left = occupancy(env, slice, part);
    if (left != (keeps ? uint32_t(kWays) : 0)) {
      fail("slice %d holds %u lines of partition %d after %s %zu, expected %d", slice, left, part, what, round + 1,
           keeps ? kWays : 0);
    }

    // a clean keeps every line and a clean-invalidate leaves memory's value to be read
    for (size_t i = 0; i < lines.size(); i++) {
      const int before = reads_of(env, lines[i]);
      const Done answer = env.request(int(i & 3), read_req(lines[i], kNoWays));
      const bool fetched = reads_of(env, lines[i]) != before;
      if (fetched == keeps) {
        fail("line %012llx %s after %s %zu", (unsigned long long)lines[i], keeps ? "not held" : "still held", what,
             round + 1);
      }
      const MemVersion memory = env.mem.current(lines[i]);
      LineData data{};
      bool poison = false;
      model_value(env, lines[i], data, poison);
      if (answer.status != Status::Ok || answer.poison != poison || answer.data != data ||
          (!keeps && (memory.data != data || memory.poison != poison))) {
        fail("read of line %012llx after %s %zu returned status %d poison %d data %s, the model has poison %d data %s "
             "and memory poison %d data %s", (unsigned long long)lines[i], what, round + 1, int(answer.status),
             answer.poison, hex_line(answer.data.data(), kAllBytes).c_str(), poison,
             hex_line(data.data(), kAllBytes).c_str(), memory.poison, hex_line(memory.data.data(), kAllBytes).c_str());
      }
    }
  }

  // lines kept clean give a last clean nothing to write
  if (ops.back() == DORL_MAINT_CLEAN && !g_stop) {
    std::vector<int> written;
    for (uint64_t line : lines) written.push_back(writes_of(env, line));
    cmd.op = DORL_MAINT_CLEAN;
    if (maint_run(env, cmd, lines, {}) < 0) return;
    wait_idle(env);
    for (size_t i = 0; i < lines.size(); i++) {
      if (writes_of(env, lines[i]) != written[i]) {
        fail("line %012llx written to memory again by a clean after it was cleaned", (unsigned long long)lines[i]);
      }
    }
  }

  // The bound is that of a step alone with 16 covered lines. A slice has 32 write buffer entries and is idle at
  // each command, so no write-back waits for an entry.
  const uint64_t bound = kStepFixedCycles + kStreamLineCycles * kWays;
  auto judge = [&](const char* kind, const char* what, const AloneWait& quiet, const AloneWait& swept) {
    const uint64_t added = swept.longest > quiet.longest ? swept.longest - quiet.longest : 0;
    std::printf("full dirty set %s reads: unloaded %llu to %llu cycles (%llu reads), longest %llu cycles during %s %s "
                "steps (%llu reads), %llu added by the step\n",
                kind, (unsigned long long)quiet.shortest, (unsigned long long)quiet.longest,
                (unsigned long long)quiet.reads, (unsigned long long)swept.longest, scope_name, what,
                (unsigned long long)swept.reads, (unsigned long long)added);
    if (quiet.reads == 0 || swept.reads == 0) {
      fail("no %s read of the set completed, so no wait was measured", kind);
      return;
    }
    // a step streams 32 words through the data array, so a read that met it waits longer than this
    if (added < uint64_t(kWays)) {
      fail("the longest %s read during the %s steps waited only %llu cycles beyond an unloaded one, so no read met a "
           "step", kind, what, (unsigned long long)added);
    }
    if (added > bound) {
      fail("a %s %s whose only covered lines are one full set of dirty lines adds %llu cycles to a %s read of the set "
           "(read sent at cycle %llu), above the %llu cycles its step may hold the set", scope_name, what,
           (unsigned long long)added, kind, (unsigned long long)swept.sent_at, (unsigned long long)bound);
    }
  };
  if (timed_clean) judge("hit", "clean", quiet_hits, swept_hits);
  if (timed_inv) judge("miss", "clean-invalidate", quiet_misses, swept_misses);
}

}  // namespace

// partition cleans of one full set of dirty lines
void test_maint_step_dirty_clean(Env& env) {
  full_dirty_set(env, DORL_MAINT_PART, std::vector<uint32_t>(8, DORL_MAINT_CLEAN));
}

// partition clean-invalidates of one full set of dirty lines
void test_maint_step_dirty_inv(Env& env) {
  full_dirty_set(env, DORL_MAINT_PART, std::vector<uint32_t>(8, DORL_MAINT_CLEAN_INV));
}

// range cleans and clean-invalidates in turn over one full set of dirty lines
void test_maint_step_dirty_range(Env& env) {
  std::vector<uint32_t> ops;
  for (int round = 0; round < 8; round++) ops.push_back(round % 2 ? DORL_MAINT_CLEAN_INV : DORL_MAINT_CLEAN);
  full_dirty_set(env, DORL_MAINT_RANGE, ops);
}

// scrub finds errors in lines that demand reads also find, and leaves a dirty line dirty
void test_scrub_ce_demand(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const uint64_t shared = fresh_line(slice, int(rng.below(kSets)));
  const uint64_t dirty = fresh_line(slice, int(rng.below(kSets)));
  const uint64_t clean = fresh_line(slice, int(rng.below(kSets)));
  const uint64_t broken = fresh_line(slice, int(rng.below(kSets)));
  const uint32_t ce_before = env.slice_reg(slice, kSregDataCeCount);
  env.apb_write(slice_addr(slice, kSregErrLogInfo), DORL_ERR_LOG_VALID);

  corrected_write(env, 0, shared, 0, 1);
  corrected_write(env, 1, dirty, 0, 2);
  Faults::get().arm(kFaultData, 1, slice, 1);
  env.request(2, read_req(clean));
  wait_idle(env);
  Faults::get().disarm();
  corrected_write(env, 3, broken, 0, 3);

  // demand reads of the shared line race the scrub step that finds the same word
  AddrPool pool;
  pool.lines.push_back(shared);
  traffic_on(env, &pool);
  for (int port = 0; port < kPorts; port++) {
    env.traffic[port].enabled = port == 1;
    fill_mix(env.traffic[port], 1.0, 0, 0, 0, 0, 0, 0);
    env.traffic[port].load = 0.3;
    env.traffic[port].part_fixed = 0;
  }
  const uint32_t interval = 4;
  const bool scrubbing = scrub_on(env, interval);
  if (scrubbing) scrub_pass(env, slice, scrub_pass_limit(interval));
  scrub_off(env);
  env.traffic_off();
  wait_idle(env);

  const uint32_t corrected = env.slice_reg(slice, kSregDataCeCount) - ce_before;
  if (corrected != 3) fail("slice %d corrected %u words, expected 3 (one per line, each written back once)", slice, corrected);
  if (env.slice_reg(slice, kSregDataUeCount) != 1) fail("slice %d SregDataUeCount is not 1 after a scrub found a 3-bit word", slice);
  const uint32_t log = must_read(env, slice_addr(slice, kSregErrLogInfo), "SregErrLogInfo");
  if (!(log & DORL_ERR_LOG_VALID) || !(log & DORL_ERR_LOG_OVERFLOW)) fail("SregErrLogInfo %08x after four errors", log);
  const uint32_t position = must_read(env, slice_addr(slice, DORL_SREG_SCRUB_POS), "SregScrubPos");
  if (position >= uint32_t(kSets)) fail("SregScrubPos %u out of range", position);

  // scrub writes nothing to memory and keeps dirty and clean lines as they were
  if (writes_of(env, dirty) || writes_of(env, clean) || writes_of(env, shared)) fail("scrub wrote a line to memory");
  expect_poison(env.request(0, read_req(broken)), true, "line with a 3-bit word found by scrub");
  env.request(1, op_req(Op::Clean, dirty));
  env.request(2, op_req(Op::Clean, clean));
  env.request(3, op_req(Op::Clean, broken));
  wait_idle(env);
  if (writes_of(env, dirty) != 1) fail("dirty line under scrub written %d times by its clean", writes_of(env, dirty));
  if (writes_of(env, clean) != 0) fail("clean line under scrub written back by a clean");
  if (writes_of(env, broken) != 1 || !env.mem.current(broken).poison) fail("line poisoned by scrub not written back with poison");
  LineData expected;
  bool poison = false;
  if (env.model.settled_value(dirty, expected, poison) && env.mem.current(dirty).data != expected) {
    fail("corrected dirty line %012llx reached memory with wrong data", (unsigned long long)dirty);
  }
}

// repeated correctable errors at one entry retire it, and the neighbours notice nothing
void test_ce_retire(Env& env) {
  Rng& rng = env.rng;
  const int part = 7;
  const int other = 8;
  const int threshold = 3;
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  no_ways_partition(env);
  env.set_mask(part, 0x000F);
  env.set_mask(other, 0x00F0);
  must_write(env, kRegRetireThreshold, threshold, "RegRetireThreshold");
  CeTable table;

  std::vector<uint64_t> neighbours;
  for (int i = 0; i < 3; i++) neighbours.push_back(fresh_line(slice, set));
  for (uint64_t line : neighbours) env.request(2, write_req(rng, line, kAllBytes, false, other));
  const uint64_t line = fresh_line(slice, set);
  const uint32_t other_occ = occupancy(env, slice, other);
  int way = -1;
  for (int round = 1; round <= threshold; round++) {
    corrected_write(env, 0, line, part, 1, round == threshold);
    const uint32_t occ_before = occupancy(env, slice, part);
    const uint64_t retire_id = env.model.maint_begin(Op::CleanInv, {line}, {});
    env.request(1, read_req(line, part));
    const uint64_t answered = g_now;
    if (way < 0) {
      wait_idle(env);
      way = ce_way(env, slice, set);
    }
    const bool retired = table.record(set, way, threshold);
    if (retired) wait_retired(env, slice, table.retire_count(), answered, kRetireStepLimit);
    wait_idle(env);
    env.model.maint_end(retire_id);
    compare_ce_table(env, slice, table, strf("after corrected error %d", round).c_str());
    const uint32_t occ_after = occupancy(env, slice, part);
    if (retired) {
      if (occ_after != occ_before - 1) fail("retirement moved partition %d occupancy from %u to %u", part, occ_before, occ_after);
      if (writes_of(env, line) != 1) fail("retired dirty line written to memory %d times", writes_of(env, line));
      if (!env.mem.current(line).poison) fail("retired poisoned line reached memory without poison");
    } else if (occ_after != occ_before) {
      fail("a corrected read moved partition %d occupancy", part);
    }
  }
  if (env.slice_reg(slice, DORL_SREG_RETIRE_COUNT) != table.retire_count()) fail("SregRetireCount is not 1 after one retirement");
  if (occupancy(env, slice, other) != other_occ) fail("retirement changed partition %d occupancy", other);
  for (uint64_t neighbour : neighbours) {
    if (!held(env, 3, neighbour)) fail("line %012llx of partition %d lost by a retirement in its set", (unsigned long long)neighbour, other);
  }

  // the retired way is never allocated again, so four new lines of the partition keep only three
  const uint32_t occ_base = occupancy(env, slice, part);
  for (int i = 0; i < 4; i++) env.request(i, write_req(rng, fresh_line(slice, set), kAllBytes, false, part));
  wait_idle(env);
  if (occupancy(env, slice, part) != occ_base + 3) {
    fail("partition %d holds %u lines in a set with one of its four ways retired", part, occupancy(env, slice, part) - occ_base);
  }

  // a write offered with the read that reaches the threshold is normally admitted before the retirement step,
  // which then writes its data back. if it comes after the step, it allocates another way and the line stays.
  const int race_set = (set + kSets / 2 + 1) % kSets;
  const uint64_t race_line = fresh_line(slice, race_set);
  int race_way = -1;
  for (int round = 1; round <= threshold; round++) {
    corrected_write(env, 0, race_line, part, 1);
    const uint32_t occ_before = occupancy(env, slice, part);
    if (round < threshold) {
      env.request(1, read_req(race_line, part));
      wait_idle(env);
      if (race_way < 0) race_way = ce_way(env, slice, race_set);
      table.record(race_set, race_way, threshold);
      continue;
    }
    const uint64_t writes_before = uint64_t(writes_of(env, race_line));
    const Req racing = write_req(rng, race_line, kAllBytes, false, part);
    const uint64_t retire_id = env.model.maint_begin(Op::CleanInv, {race_line}, {});
    int finished = 0;
    uint64_t answered = 0;
    env.offer(1, read_req(race_line, part), [&](const Done& done) {
      finished++;
      answered = done.t_done;
    });
    env.offer(2, racing, [&](const Done&) { finished++; });
    env.wait_until([&] { return finished == 2; }, 20000);
    table.record(race_set, race_way, threshold);
    wait_retired(env, slice, table.retire_count(), answered ? answered : g_now, kRetireStepLimit);
    wait_idle(env);
    env.model.maint_end(retire_id);
    compare_ce_table(env, slice, table, "after a retirement raced by a write");

    const bool stayed = held(env, 3, race_line);
    const uint32_t occ_after = occupancy(env, slice, part);
    const bool written_back = std::memcmp(env.mem.current(race_line).data.data(), racing.data.data(), kLineBytes) == 0;
    if (uint64_t(writes_of(env, race_line)) != writes_before + 1) {
      fail("retirement of a dirty line raced by a write wrote memory %llu times",
           (unsigned long long)(writes_of(env, race_line) - writes_before));
    }
    if (stayed && (occ_after != occ_before || written_back)) {
      fail("write admitted after the retirement step: occupancy %u to %u, memory %s the write's data", occ_before,
           occ_after, written_back ? "holds" : "lacks");
    }
    if (!stayed && (occ_after != occ_before - 1 || !written_back)) {
      fail("write admitted before the retirement step: occupancy %u to %u, memory %s the write's data", occ_before,
           occ_after, written_back ? "holds" : "lacks");
    }
  }

  // more locations fill the table, and the last one replaces the oldest entry of the lowest count
  std::vector<int> sets;
  for (int i = 1; sets.size() < kCeTableEntries; i++) sets.push_back((set + 37 * i) % kSets);
  for (size_t i = 0; i < sets.size(); i++) {
    const uint64_t spare = fresh_line(slice, sets[i]);
    for (int repeat = 0; repeat < (i == 0 ? 2 : 1); repeat++) {
      corrected_write(env, int(i & 3), spare, 0, 1);
      env.request(int((i + 1) & 3), read_req(spare));
      wait_idle(env);
      table.record(sets[i], ce_way(env, slice, sets[i]), threshold);
      compare_ce_table(env, slice, table, strf("after a corrected error in set %d", sets[i]).c_str());
    }
  }

  // set-and-way invalidate returns the way
  MaintCmd cmd;
  cmd.op = DORL_MAINT_INV;
  cmd.scope = DORL_MAINT_SET_WAY;
  cmd.slice = slice;
  cmd.set = set;
  cmd.way = way;
  std::vector<uint64_t> in_set;
  env.model.lines_in_set(slice, set, in_set);
  const int64_t retired_taken = maint_run(env, cmd, {}, in_set);
  if (retired_taken < 0 || uint64_t(retired_taken) > kSetWayLimit) {
    fail("set-and-way invalidate of a retired entry took %lld cycles, at most %llu allowed", (long long)retired_taken,
         (unsigned long long)kSetWayLimit);
  }
  table.release(set, way);
  compare_ce_table(env, slice, table, "after the set-and-way invalidate");
  const uint32_t occ_freed = occupancy(env, slice, part);
  env.request(0, write_req(rng, fresh_line(slice, set), kAllBytes, false, part));
  if (occupancy(env, slice, part) != occ_freed + 1) fail("the way returned by set-and-way invalidate was not allocated");

  // the last error at a location found by scrub retires it by a step that follows the scrub step
  const int scrub_set = (set + kSets / 2 + 3) % kSets;
  const uint64_t scrubbed = fresh_line(slice, scrub_set);
  int scrub_way = -1;
  for (int round = 1; round < threshold; round++) {
    corrected_write(env, 0, scrubbed, part, 1);
    env.request(1, read_req(scrubbed, part));
    wait_idle(env);
    if (scrub_way < 0) scrub_way = ce_way(env, slice, scrub_set);
    table.record(scrub_set, scrub_way, threshold);
  }
  corrected_write(env, 0, scrubbed, part, 1);
  const uint32_t occ_scrub = occupancy(env, slice, part);
  const uint64_t scrub_id = env.model.maint_begin(Op::CleanInv, {scrubbed}, {});
  if (!table.record(scrub_set, scrub_way, threshold)) fail("the model does not retire the location at the threshold");
  if (scrub_on(env, 0)) wait_retired(env, slice, table.retire_count(), g_now, scrub_pass_limit(0));
  scrub_off(env);
  wait_idle(env);
  env.model.maint_end(scrub_id);
  compare_ce_table(env, slice, table, "after a retirement found by scrub");
  if (occupancy(env, slice, part) != occ_scrub - 1) fail("retirement after scrub left partition %d occupancy at %u, expected %u", part, occupancy(env, slice, part), occ_scrub - 1);
  if (writes_of(env, scrubbed) != 1) fail("dirty line retired after scrub written to memory %d times", writes_of(env, scrubbed));
  if (held(env, 2, scrubbed)) fail("line %012llx still held after its way was retired", (unsigned long long)scrubbed);
}

// set-and-way invalidate of a lost entry ends poisoned misses in its set
void test_lost_entry_setway(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 2; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    const uint64_t line = fresh_line(slice, set);
    const uint64_t victim = fresh_line(slice, set);
    env.request(0, write_req(rng, line));
    wait_idle(env);
    env.apb_write(slice_addr(slice, kSregErrLogInfo), DORL_ERR_LOG_VALID);
    const uint32_t lost_before = env.slice_reg(slice, kSregTagUeCount);
    Faults::get().arm(kFaultTag, 2, slice, 1);
    env.request(1, write_req(rng, victim));
    wait_idle(env);
    Faults::get().disarm();
    env.request(2, read_req(line));
    expect_poison(env.request(3, read_req(fresh_line(slice, set))), true, "read miss in a set with a lost entry");
    if (env.slice_reg(slice, kSregTagUeCount) != lost_before + 1) fail("slice %d lost entry not counted once", slice);

    const uint32_t log = env.slice_reg(slice, kSregErrLogInfo);
    if (!(log & DORL_ERR_LOG_VALID) || log_field(log, DORL_ERR_LOG_CLASS_LSB, DORL_ERR_LOG_CLASS_W) != int(DORL_ERR_TAG_UE) ||
        log_field(log, DORL_ERR_LOG_SET_LSB, DORL_ERR_LOG_SET_W) != set) {
      fail("SregErrLogInfo %08x does not log the lost entry in set %d", log, set);
      continue;
    }
    MaintCmd cmd;
    cmd.op = DORL_MAINT_INV;
    cmd.scope = DORL_MAINT_SET_WAY;
    cmd.slice = slice;
    cmd.set = set;
    cmd.way = log_field(log, DORL_ERR_LOG_WAY_LSB, DORL_ERR_LOG_WAY_W);
    std::vector<uint64_t> in_set;
    env.model.lines_in_set(slice, set, in_set);
    const int64_t taken = maint_run(env, cmd, {}, in_set);
    if (taken < 0 || uint64_t(taken) > kSetWayLimit) {
      fail("set-and-way invalidate of a lost entry took %lld cycles, at most %llu allowed", (long long)taken,
           (unsigned long long)kSetWayLimit);
    }

    // the model still allows poison in a set that once held a lost entry, so these reads check it directly
    for (int i = 0; i < 4; i++) {
      expect_poison(env.request(i, read_req(fresh_line(slice, set))), false, "read miss after the lost entry was cleared");
    }
    expect_poison(env.request(0, read_req(line)), false, "read of a good line in the cleared set");
    for (int i = 0; i < kWays; i++) env.request(i & 3, write_req(rng, fresh_line(slice, set)));
    wait_idle(env);
  }
}

// an invalidate by range covering a marked line that is not cached releases its marker, and a clean or
// clean-invalidate by range, which writes nothing back, does not
void test_range_marker(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  std::vector<uint64_t> marked;
  for (int i = 0; i < 2; i++) marked.push_back(fresh_line(slice, int(rng.below(kSets))));
  for (uint64_t line : marked) env.request(0, write_req(rng, line));
  wait_idle(env);
  env.memory->err_write = 1.0;
  for (uint64_t line : marked) env.request(1, op_req(Op::CleanInv, line));
  wait_idle(env);
  env.memory->err_write = 0;
  MarkerTable table;
  for (uint64_t line : marked) table.fail(line);
  auto expect_markers = [&](const char* when) {
    const uint32_t got = env.slice_reg(slice, kSregMarkerCount);
    if (got != table.count_reg()) fail("slice %d SregMarkerCount %08x %s, expected %08x", slice, got, when, table.count_reg());
    const uint32_t failures = env.slice_reg(slice, kSregDataUeCount);
    if (failures != table.failures()) fail("slice %d SregDataUeCount %u %s, expected %u", slice, failures, when, table.failures());
  };
  expect_markers("after two failed write-backs");
  for (uint64_t line : marked) expect_poison(env.request(2, read_req(line)), table.poisons(line), "read of a marked line");

  // clean and clean-invalidate by range keep the marker, invalidate by range releases it
  MaintCmd cmd;
  cmd.scope = DORL_MAINT_RANGE;
  cmd.op = DORL_MAINT_CLEAN;
  cmd.first = marked[0] - 3;
  cmd.last = marked[0] + 3;
  std::vector<uint64_t> covered;
  for (uint64_t line = cmd.first; line <= cmd.last; line++) covered.push_back(line);
  maint_run(env, cmd, covered, {});
  expect_markers("after a clean by range of a marked line");
  expect_poison(env.request(3, read_req(marked[0])), table.poisons(marked[0]), "marked line after a clean by range");
  cmd.op = DORL_MAINT_CLEAN_INV;
  maint_run(env, cmd, covered, {});
  expect_markers("after a clean-invalidate by range of a marked line");
  expect_poison(env.request(0, read_req(marked[0])), table.poisons(marked[0]), "marked line after a clean-invalidate by range");
  cmd.op = DORL_MAINT_INV;
  maint_run(env, cmd, covered, {});
  table.release_range(cmd.first, cmd.last);
  expect_markers("after an invalidate by range covering one of the marked lines");
  expect_poison(env.request(0, read_req(marked[0])), table.poisons(marked[0]), "marked line after an invalidate by range");
  expect_poison(env.request(1, read_req(marked[1])), table.poisons(marked[1]), "marked line outside the range");
  cmd.op = DORL_MAINT_INV;
  cmd.first = marked[1];
  cmd.last = marked[1];
  maint_run(env, cmd, {marked[1]}, {});
  table.release_range(cmd.first, cmd.last);
  expect_markers("after an invalidate by range of the other marked line");
  expect_poison(env.request(2, read_req(marked[1])), table.poisons(marked[1]), "marked line after an invalidate by range");

  // a range of one line and one of the whole address space take the same time on a clean cache
  cmd.op = DORL_MAINT_CLEAN;
  cmd.first = 0;
  cmd.last = (1ull << kLineAddrW) - 1;
  maint_run(env, cmd, {}, {});
  const int64_t whole = maint_run(env, cmd, {}, {});
  cmd.first = cmd.last = marked[0];
  const int64_t single = maint_run(env, cmd, {marked[0]}, {});
  if (whole < 0 || single < 0 || std::llabs(whole - single) > 64 + whole / 10) {
    fail("clean by range took %lld cycles for the whole space and %lld for one line", (long long)whole, (long long)single);
  }

  // a range that covers no line in the cache is done within the sweep bound
  cmd.op = DORL_MAINT_INV;
  cmd.first = 1ull << (kLineAddrW - 1);
  cmd.last = (1ull << kLineAddrW) - 1;
  const int64_t empty = maint_run(env, cmd, {}, {});
  if (empty < 0 || uint64_t(empty) > kEmptySweepLimit) {
    fail("invalidate by a range without lines took %lld cycles, at most %llu allowed", (long long)empty,
         (unsigned long long)kEmptySweepLimit);
  }
}

// reset in the middle of a sweep and of a scrub pass abandons both
void test_reset_sweep(Env& env) {
  Rng& rng = env.rng;
  const int part = 2;
  for (int round = 0; round < 2; round++) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < 64; i++) lines.push_back(fresh_line(rng));
    for (uint64_t line : lines) env.offer(int(line & 3), write_req(rng, line, kAllBytes, false, part));
    wait_idle(env);
    if (round == 0) {
      MaintCmd cmd;
      cmd.part = part;
      if (maint_start(env, cmd)) {
        env.run(kSets / 2);
        if (!maint_busy(env)) fail("partition flush finished before the reset meant to cut it");
      }
    } else if (scrub_on(env, 2)) {
      env.run(kSets);
      if (must_read(env, slice_addr(0, DORL_SREG_SCRUB_POS), "SregScrubPos") == 0) fail("scrub did not move before the reset");
    }
    const uint64_t writes = env.memory->writes;
    env.reset_block(3 + round);
    if (env.memory->writes != writes) fail("memory writes issued while rst_ni was low");
    env.wait_init();
    configure(env);

    const uint32_t status = must_read(env, DORL_REG_MAINT_STATUS, "RegMaintStatus");
    if (status != 0) fail("RegMaintStatus %08x after a reset in mid-sweep", status);
    if (must_read(env, DORL_REG_SCRUB_CTRL, "RegScrubCtrl") != DORL_SCRUB_CTRL_RESET) fail("scrub still enabled after reset");
    if (env.apb_read(kRegIrqStatus) != 0) fail("interrupt status set after reset");
    env.run(4 * kSets);
    for (int slice = 0; slice < kSlices; slice++) {
      if (must_read(env, slice_addr(slice, DORL_SREG_SCRUB_POS), "SregScrubPos") != 0 ||
          must_read(env, slice_addr(slice, DORL_SREG_SCRUB_PASSES), "SregScrubPasses") != 0) {
        fail("slice %d scrub position or pass count moved after reset", slice);
      }
    }
    if (env.memory->writes != writes) fail("memory written after reset without a request");

    // the next command runs normally
    MaintCmd again;
    again.part = part;
    const int64_t taken = maint_run(env, again, {}, {});
    if (taken < 0 || uint64_t(taken) > kEmptySweepLimit) {
      fail("partition flush of an empty cache after reset took %lld cycles, at most %llu allowed", (long long)taken,
           (unsigned long long)kEmptySweepLimit);
    }
  }
}

namespace {

// a partition whose mask holds one way places each new line in that way
uint64_t place(Env& env, int port, const Req& req, int way) {
  env.set_mask(req.part, 1u << way);
  env.request(port, req);
  return req.line;
}

MaintCmd setway_cmd(uint32_t op, uint64_t line, int way) {
  MaintCmd cmd;
  cmd.op = op;
  cmd.scope = DORL_MAINT_SET_WAY;
  cmd.slice = slice_of(line);
  cmd.set = set_of(line);
  cmd.way = way;
  return cmd;
}

void expect_memory(Env& env, uint64_t line, const Req& written, bool poison, const char* what) {
  const MemVersion memory = env.mem.current(line);
  if (memory.data != written.data || memory.poison != poison) {
    fail("%s: memory holds %s poison %d for line %012llx, expected %s poison %d", what,
         hex_line(memory.data.data(), kAllBytes).c_str(), memory.poison, (unsigned long long)line,
         hex_line(written.data.data(), kAllBytes).c_str(), poison);
  }
}

}  // namespace

// clean and clean-invalidate by set and way of dirty, poisoned and clean lines
void test_setway_clean(Env& env) {
  Rng& rng = env.rng;
  const int part = 9;
  const int first_set = int(rng.below(kSets));
  no_ways_partition(env);
  for (int round = 0; round < 3; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = (first_set + 97 * round) % kSets;
    const int base = round * 5 % (kWays - 5);
    const Req dirty = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const Req poisoned = write_req(rng, fresh_line(slice, set), kAllBytes, true, part);
    const Req dirty_inv = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const uint64_t clean = place(env, 1, read_req(fresh_line(slice, set), part), base + 1);
    const uint64_t clean_inv = place(env, 2, read_req(fresh_line(slice, set), part), base + 4);
    place(env, 0, dirty, base);
    place(env, 3, poisoned, base + 2);
    place(env, 0, dirty_inv, base + 3);
    wait_idle(env);
    const uint32_t occ = occupancy(env, slice, part);

    // clean keeps the line and writes it back once
    for (int repeat = 0; repeat < 2; repeat++) {
      maint_run(env, setway_cmd(DORL_MAINT_CLEAN, dirty.line, base), {dirty.line}, {});
      maint_run(env, setway_cmd(DORL_MAINT_CLEAN, poisoned.line, base + 2), {poisoned.line}, {});
      if (writes_of(env, dirty.line) != 1 || writes_of(env, poisoned.line) != 1) {
        fail("set-and-way clean %d of two dirty lines gave %d and %d memory writes, expected 1 and 1", repeat + 1,
             writes_of(env, dirty.line), writes_of(env, poisoned.line));
      }
    }
    expect_memory(env, dirty.line, dirty, false, "set-and-way clean of a dirty line");
    if (!env.mem.current(poisoned.line).poison) fail("set-and-way clean wrote poisoned line %012llx without WUSER", (unsigned long long)poisoned.line);
    const int64_t taken = maint_run(env, setway_cmd(DORL_MAINT_CLEAN, clean, base + 1), {clean}, {});
    if (taken < 0 || uint64_t(taken) > kSetWayLimit) {
      fail("set-and-way clean of a clean line took %lld cycles, at most %llu allowed", (long long)taken,
           (unsigned long long)kSetWayLimit);
    }
    if (writes_of(env, clean)) fail("set-and-way clean of clean line %012llx wrote memory", (unsigned long long)clean);
    if (occupancy(env, slice, part) != occ) fail("set-and-way clean moved partition %d occupancy from %u to %u", part, occ, occupancy(env, slice, part));
    for (uint64_t line : {dirty.line, poisoned.line, clean}) {
      if (!held(env, int(line & 3), line)) fail("line %012llx not held after a set-and-way clean", (unsigned long long)line);
    }
    expect_poison(env.request(1, read_req(poisoned.line, part)), true, "poisoned line after a set-and-way clean");

    // clean-invalidate writes back the dirty line and removes both
    maint_run(env, setway_cmd(DORL_MAINT_CLEAN_INV, dirty_inv.line, base + 3), {dirty_inv.line}, {});
    const int64_t removed = maint_run(env, setway_cmd(DORL_MAINT_CLEAN_INV, clean_inv, base + 4), {clean_inv}, {});
    if (removed < 0 || uint64_t(removed) > kSetWayLimit) {
      fail("set-and-way clean-invalidate of a clean line took %lld cycles, at most %llu allowed", (long long)removed,
           (unsigned long long)kSetWayLimit);
    }
    if (writes_of(env, dirty_inv.line) != 1) fail("set-and-way clean-invalidate of a dirty line wrote memory %d times", writes_of(env, dirty_inv.line));
    if (writes_of(env, clean_inv)) fail("set-and-way clean-invalidate of clean line %012llx wrote memory", (unsigned long long)clean_inv);
    expect_memory(env, dirty_inv.line, dirty_inv, false, "set-and-way clean-invalidate of a dirty line");
    if (occupancy(env, slice, part) != occ - 2) {
      fail("two set-and-way clean-invalidates moved partition %d occupancy from %u to %u", part, occ, occupancy(env, slice, part));
    }
    for (uint64_t line : {dirty_inv.line, clean_inv}) {
      if (held(env, int(line & 3), line)) fail("line %012llx still held after a set-and-way clean-invalidate", (unsigned long long)line);
    }

    // an invalid way is left alone
    maint_run(env, setway_cmd(DORL_MAINT_CLEAN_INV, dirty.line, base + 5), {}, {});
    if (occupancy(env, slice, part) != occ - 2) fail("set-and-way clean-invalidate of an invalid way changed occupancy");
    for (uint64_t line : {dirty.line, poisoned.line, clean}) {
      if (!held(env, int(line & 3), line)) fail("line %012llx lost by a clean-invalidate of another way", (unsigned long long)line);
    }
  }
}

namespace {

struct ErrLogExpect {
  uint32_t cls = DORL_ERR_DATA_CE;
  int word = 0;
  int way = 0;
  int set = 0;
  uint32_t source = DORL_ERR_SRC_MAINT;
};

// one entry from the read that found the error, and nothing logged after it
void expect_err_log(Env& env, int slice, const ErrLogExpect& want, const char* what) {
  const uint32_t info = must_read(env, slice_addr(slice, kSregErrLogInfo), "SregErrLogInfo");
  const bool right = (info & DORL_ERR_LOG_VALID) && !(info & DORL_ERR_LOG_OVERFLOW) &&
                     DORL_FIELD(info, DORL_ERR_LOG_CLASS_LSB, DORL_ERR_LOG_CLASS_W) == want.cls &&
                     bool(info & DORL_ERR_LOG_WORD) == bool(want.word) &&
                     DORL_FIELD(info, DORL_ERR_LOG_SOURCE_LSB, DORL_ERR_LOG_SOURCE_W) == want.source &&
                     log_field(info, DORL_ERR_LOG_WAY_LSB, DORL_ERR_LOG_WAY_W) == want.way &&
                     log_field(info, DORL_ERR_LOG_SET_LSB, DORL_ERR_LOG_SET_W) == want.set;
  if (!right) {
    fail("%s: SregErrLogInfo of slice %d is %08x, expected valid without overflow, class %u, word %d, source %u, "
         "way %d, set %d", what, slice, info, want.cls, want.word, want.source, want.way, want.set);
  }
}

void clear_error_logs(Env& env, int slice) {
  must_write(env, slice_addr(slice, kSregErrLogInfo), DORL_ERR_LOG_VALID, "SregErrLogInfo");
  must_write(env, slice_addr(slice, kSregUeAddrHi), DORL_UE_ADDR_VALID, "SregUeAddrHi");
}

// a dirty line placed in a known way, with one pattern in one of its words
bool dirty_with_pattern(Env& env, int port, const Req& line, int way, int bits, int word) {
  const uint64_t injected = Faults::get().count(kFaultData, bits);
  wait_idle(env);
  Faults::get().arm_word(kFaultData, bits, slice_of(line.line), word);
  place(env, port, line, way);
  wait_idle(env);
  Faults::get().disarm();
  if (Faults::get().count(kFaultData, bits) == injected + 1) return true;
  fail("no %d-bit pattern reached word %d of line %012llx", bits, word, (unsigned long long)line.line);
  return false;
}

// two reads after a clean of a line with a corrected word hit the kept line without a further count
void expect_kept_reads(Env& env, const std::string& what, const Req& dirty, int slice, int part, int first_port,
                       uint32_t ce_clean, uint32_t retired, uint32_t occ, const CeTable& table) {
  for (int read = 0; read < 2; read++) {
    const int port = (first_port + read) & 3;
    const int fills = reads_of(env, dirty.line);
    const Done done = env.request(port, read_req(dirty.line, kNoWays));
    wait_idle(env);
    const std::string which = strf("%s, read %d after the clean (port %d, cycles %llu to %llu)", what.c_str(), read + 1,
                                   port, (unsigned long long)done.t_issue, (unsigned long long)done.t_done);
    expect_status(done, Status::Ok, which.c_str());
    expect_poison(done, false, which.c_str());
    if (std::memcmp(done.data.data(), dirty.data.data(), kLineBytes) != 0) {
      fail("%s: returned %s, expected %s", which.c_str(), hex_line(done.data.data(), kAllBytes).c_str(),
           hex_line(dirty.data.data(), kAllBytes).c_str());
    }
    if (reads_of(env, dirty.line) != fills) fail("%s: the line was read from memory, so the clean did not keep it", which.c_str());
    const uint32_t now = env.slice_reg(slice, kSregDataCeCount);
    if (now != ce_clean) fail("%s: SregDataCeCount rose from %u to %u", which.c_str(), ce_clean, now);
  }
  const uint32_t retired_after = must_read(env, slice_addr(slice, DORL_SREG_RETIRE_COUNT), "SregRetireCount");
  if (retired_after != retired) fail("%s: SregRetireCount went from %u to %u", what.c_str(), retired, retired_after);
  compare_ce_table(env, slice, table, (what + ", after both reads").c_str());
  if (occupancy(env, slice, part) != occ) fail("%s: partition %d occupancy went from %u to %u", what.c_str(), part, occ, occupancy(env, slice, part));
}

}  // namespace

// a set-and-way clean finds a correctable word in a dirty line, corrects it in the array and counts it once
void test_maint_clean_ce(Env& env) {
  Rng& rng = env.rng;
  const int part = 10;
  const int threshold = 2;
  no_ways_partition(env);
  must_write(env, kRegRetireThreshold, threshold, "RegRetireThreshold");
  std::map<int, CeTable> tables;
  for (int round = 0; round < 4 && !g_stop; round++) {
    const int slice = (1 + 3 * round) % kSlices;
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const int word = round & 1;
    const Req dirty = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const std::string what = strf("round %d, clean of line %012llx in set %d way %d of slice %d with a 1-bit error in "
                                  "word %d", round, (unsigned long long)dirty.line, set, way, slice, word);
    if (!dirty_with_pattern(env, round & 3, dirty, way, 1, word)) continue;
    clear_error_logs(env, slice);
    const uint32_t ce = env.slice_reg(slice, kSregDataCeCount);
    const uint32_t ue = env.slice_reg(slice, kSregDataUeCount);
    const uint32_t retired = must_read(env, slice_addr(slice, DORL_SREG_RETIRE_COUNT), "SregRetireCount");
    const uint32_t occ = occupancy(env, slice, part);

    maint_run(env, setway_cmd(DORL_MAINT_CLEAN, dirty.line, way), {dirty.line}, {});
    wait_idle(env);
    CeTable& table = tables[slice];
    table.record(set, way, threshold);
    const uint32_t ce_clean = env.slice_reg(slice, kSregDataCeCount);
    if (ce_clean != ce + 1 || env.slice_reg(slice, kSregDataUeCount) != ue) {
      fail("%s: the clean counted %u corrected and %u uncorrectable words, expected 1 and 0", what.c_str(),
           ce_clean - ce, env.slice_reg(slice, kSregDataUeCount) - ue);
    }
    expect_err_log(env, slice, {DORL_ERR_DATA_CE, word, way, set}, what.c_str());
    compare_ce_table(env, slice, table, (what + ", after the clean").c_str());
    if (writes_of(env, dirty.line) != 1) fail("%s: memory written %d times", what.c_str(), writes_of(env, dirty.line));
    expect_memory(env, dirty.line, dirty, false, what.c_str());

    // both reads hit the kept line and find the word already corrected
    expect_kept_reads(env, what, dirty, slice, part, (round + 1) & 3, ce_clean, retired, occ, table);
  }
  if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_CE)) fail("CE status not set by words corrected by a clean");
}

// a set-and-way clean finds an uncorrectable word in a dirty line, which is kept poisoned and reaches memory poisoned
void test_maint_clean_ue(Env& env) {
  Rng& rng = env.rng;
  const int part = 11;
  no_ways_partition(env);
  for (int round = 0; round < 4 && !g_stop; round++) {
    const int slice = (2 + 3 * round) % kSlices;
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const int word = round & 1;
    const Req dirty = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const std::string what = strf("round %d, clean of line %012llx in set %d way %d of slice %d with a 3-bit error in "
                                  "word %d", round, (unsigned long long)dirty.line, set, way, slice, word);
    if (!dirty_with_pattern(env, round & 3, dirty, way, 3, word)) continue;
    clear_error_logs(env, slice);
    const uint32_t ce = env.slice_reg(slice, kSregDataCeCount);
    const uint32_t ue = env.slice_reg(slice, kSregDataUeCount);

    maint_run(env, setway_cmd(DORL_MAINT_CLEAN, dirty.line, way), {dirty.line}, {});
    wait_idle(env);
    const uint32_t ue_clean = env.slice_reg(slice, kSregDataUeCount);
    if (ue_clean != ue + 1) fail("%s: the clean counted %u uncorrectable words, expected 1", what.c_str(), ue_clean - ue);
    if (writes_of(env, dirty.line) != 1) {
      fail("%s: memory written %d times", what.c_str(), writes_of(env, dirty.line));
    } else if (!env.mem.current(dirty.line).poison) {
      fail("%s: memory received the line without WUSER", what.c_str());
    }

    // the line stays in the cache, poisoned
    const int fills = reads_of(env, dirty.line);
    const Done done = env.request((round + 1) & 3, read_req(dirty.line, kNoWays));
    wait_idle(env);
    const std::string read_what = strf("%s, read after the clean (port %d, cycles %llu to %llu)", what.c_str(),
                                       (round + 1) & 3, (unsigned long long)done.t_issue, (unsigned long long)done.t_done);
    expect_status(done, Status::Ok, read_what.c_str());
    expect_poison(done, true, read_what.c_str());
    if (reads_of(env, dirty.line) != fills) fail("%s: the line was read from memory, so the clean did not keep it", read_what.c_str());

    const uint32_t ue_read = env.slice_reg(slice, kSregDataUeCount);
    const uint32_t ce_read = env.slice_reg(slice, kSregDataCeCount);
    if (ue_read != ue + 1 || ce_read != ce) {
      fail("%s: the clean and the read counted %u uncorrectable and %u corrected words, expected 1 and 0",
           read_what.c_str(), ue_read - ue, ce_read - ce);
    }
    expect_err_log(env, slice, {DORL_ERR_DATA_UE, word, way, set}, read_what.c_str());
    const uint32_t hi = env.slice_reg(slice, kSregUeAddrHi);
    const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
    const uint64_t logged = (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
                            (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
    if (!(hi & DORL_UE_ADDR_VALID) || logged != (dirty.line << 6)) {
      fail("%s: SregUeAddr %08x %08x, expected the line address %012llx", what.c_str(), hi, lo,
           (unsigned long long)(dirty.line << 6));
    }

    // a full write clears the poison
    env.request((round + 2) & 3, write_req(rng, dirty.line, kAllBytes, false, part));
    expect_poison(env.request((round + 3) & 3, read_req(dirty.line, kNoWays)), false, (what + ", after a full write").c_str());
  }
  if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_UE)) fail("UE status not set by words found uncorrectable by a clean");
}

#ifdef DORL_VARIANT_RING

// a clean line request keeps its dirty line, writes a corrected word back and poisons the line after an uncorrectable one
void test_ring_clean_kept(Env& env) {
  Rng& rng = env.rng;
  const int part = 12;
  const int threshold = 2;
  no_ways_partition(env);
  must_write(env, kRegRetireThreshold, threshold, "RegRetireThreshold");

  // corrected word, counted once and not retired
  {
    const int slice = 3;
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const int word = 0;
    const Req dirty = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const std::string what = strf("clean request of line %012llx in set %d way %d of slice %d with a 1-bit error in "
                                  "word %d", (unsigned long long)dirty.line, set, way, slice, word);
    if (dirty_with_pattern(env, 0, dirty, way, 1, word)) {
      clear_error_logs(env, slice);
      const uint32_t ce = env.slice_reg(slice, kSregDataCeCount);
      const uint32_t ue = env.slice_reg(slice, kSregDataUeCount);
      const uint32_t retired = must_read(env, slice_addr(slice, DORL_SREG_RETIRE_COUNT), "SregRetireCount");
      const uint32_t occ = occupancy(env, slice, part);

      expect_status(env.request(1, op_req(Op::Clean, dirty.line, part)), Status::Ok, what.c_str());
      wait_idle(env);
      CeTable table;
      table.record(set, way, threshold);
      const uint32_t ce_clean = env.slice_reg(slice, kSregDataCeCount);
      if (ce_clean != ce + 1 || env.slice_reg(slice, kSregDataUeCount) != ue) {
        fail("%s: the clean counted %u corrected and %u uncorrectable words, expected 1 and 0", what.c_str(),
             ce_clean - ce, env.slice_reg(slice, kSregDataUeCount) - ue);
      }
      expect_err_log(env, slice, {DORL_ERR_DATA_CE, word, way, set, DORL_ERR_SRC_REQUEST}, what.c_str());
      compare_ce_table(env, slice, table, (what + ", after the clean").c_str());
      if (writes_of(env, dirty.line) != 1) fail("%s: memory written %d times", what.c_str(), writes_of(env, dirty.line));
      expect_memory(env, dirty.line, dirty, false, what.c_str());

      expect_kept_reads(env, what, dirty, slice, part, 2, ce_clean, retired, occ, table);
    }
  }

  // uncorrectable word, the kept line poisoned and counted once
  if (!g_stop) {
    const int slice = 5;
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const int word = 1;
    const Req dirty = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const std::string what = strf("clean request of line %012llx in set %d way %d of slice %d with a 3-bit error in "
                                  "word %d", (unsigned long long)dirty.line, set, way, slice, word);
    if (dirty_with_pattern(env, 0, dirty, way, 3, word)) {
      clear_error_logs(env, slice);
      const uint32_t ce = env.slice_reg(slice, kSregDataCeCount);
      const uint32_t ue = env.slice_reg(slice, kSregDataUeCount);

      expect_status(env.request(1, op_req(Op::Clean, dirty.line, part)), Status::Ok, what.c_str());
      wait_idle(env);
      const uint32_t ue_clean = env.slice_reg(slice, kSregDataUeCount);
      if (ue_clean != ue + 1) fail("%s: the clean counted %u uncorrectable words, expected 1", what.c_str(), ue_clean - ue);
      if (writes_of(env, dirty.line) != 1) {
        fail("%s: memory written %d times", what.c_str(), writes_of(env, dirty.line));
      } else if (!env.mem.current(dirty.line).poison) {
        fail("%s: memory received the line without WUSER", what.c_str());
      }

      const int fills = reads_of(env, dirty.line);
      const Done done = env.request(2, read_req(dirty.line, kNoWays));
      wait_idle(env);
      const std::string read_what = strf("%s, read after the clean (port 2, cycles %llu to %llu)", what.c_str(),
                                         (unsigned long long)done.t_issue, (unsigned long long)done.t_done);
      expect_status(done, Status::Ok, read_what.c_str());
      expect_poison(done, true, read_what.c_str());
      if (reads_of(env, dirty.line) != fills) fail("%s: the line was read from memory, so the clean did not keep it", read_what.c_str());

      const uint32_t ue_read = env.slice_reg(slice, kSregDataUeCount);
      const uint32_t ce_read = env.slice_reg(slice, kSregDataCeCount);
      if (ue_read != ue + 1 || ce_read != ce) {
        fail("%s: the clean and the read counted %u uncorrectable and %u corrected words, expected 1 and 0",
             read_what.c_str(), ue_read - ue, ce_read - ce);
      }
      expect_err_log(env, slice, {DORL_ERR_DATA_UE, word, way, set, DORL_ERR_SRC_REQUEST}, read_what.c_str());
      const uint32_t hi = env.slice_reg(slice, kSregUeAddrHi);
      const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
      const uint64_t logged = (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
                              (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
      if (!(hi & DORL_UE_ADDR_VALID) || logged != (dirty.line << 6)) {
        fail("%s: SregUeAddr %08x %08x, expected the line address %012llx", what.c_str(), hi, lo,
             (unsigned long long)(dirty.line << 6));
      }
    }
  }
  if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_CE)) fail("CE status not set by a word corrected by a clean request");
  if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_UE)) fail("UE status not set by a word found uncorrectable by a clean request");
}

#endif

// memory writes of maintenance answered with an error set the error bit and mark their lines
void test_maint_wb_error(Env& env) {
  Rng& rng = env.rng;
  no_ways_partition(env);
  env.apb_write(kRegIrqEnable, DORL_IRQ_UE);
  for (int round = 0; round < 4; round++) {
    const int part = 13 + round;
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const Req line = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    place(env, round & 3, line, way);
    wait_idle(env);
    env.apb_write(slice_addr(slice, kSregUeAddrHi), DORL_UE_ADDR_VALID);
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    const uint32_t ue_before = env.slice_reg(slice, kSregDataUeCount);
    const uint32_t marked_before = DORL_FIELD(env.slice_reg(slice, kSregMarkerCount), DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);

    // set-and-way clean-invalidate, partition clean, range clean and set-and-way clean in turn
    MaintCmd cmd = setway_cmd(round & 1 ? DORL_MAINT_CLEAN : DORL_MAINT_CLEAN_INV, line.line, way);
    if (round == 1) {
      cmd.scope = DORL_MAINT_PART;
      cmd.part = part;
    } else if (round == 2) {
      cmd.op = DORL_MAINT_CLEAN;
      cmd.scope = DORL_MAINT_RANGE;
      cmd.first = line.line;
      cmd.last = line.line;
    }
    const bool removes = cmd.op == DORL_MAINT_CLEAN_INV;
    env.memory->err_write = 1.0;
    env.memory->error_resp = round & 1 ? 2 : 3;
    if (maint_start(env, cmd)) {
      const uint64_t id = env.model.maint_begin(model_op(cmd.op), {line.line}, {});
      maint_wait(env, kSweepLimit, true);
      env.model.maint_end(id);
    }
    wait_idle(env);
    env.memory->err_write = 0;
    env.memory->error_resp = 0;
    if (writes_of(env, line.line) != 1) fail("maintenance wrote dirty line %012llx %d times", (unsigned long long)line.line, writes_of(env, line.line));

    const uint32_t ue = env.slice_reg(slice, kSregDataUeCount);
    const uint32_t marked = DORL_FIELD(env.slice_reg(slice, kSregMarkerCount), DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);
    if (ue != ue_before + 1) fail("slice %d SregDataUeCount went from %u to %u on one failed maintenance write", slice, ue_before, ue);
    if (marked != marked_before + 1) fail("slice %d holds %u markers after a failed maintenance write, %u before", slice, marked, marked_before);
    const uint32_t hi = env.slice_reg(slice, kSregUeAddrHi);
    const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
    const uint64_t logged = (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
                            (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
    if (!(hi & DORL_UE_ADDR_VALID) || logged != (line.line << 6)) {
      fail("SregUeAddr %08x %08x after the failed maintenance write of %012llx", hi, lo, (unsigned long long)(line.line << 6));
    }
    if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_UE)) fail("UE status not set by a failed maintenance write");
    env.run(2);
    if (!env.top->irq_ue_o) fail("irq_ue_o low with the UE interrupt pending and enabled");

    // a removed line reads as poison from its marker, and a kept line is removed, which writes nothing and so
    // keeps the marker until the full write releases it
    if (removes) {
      expect_poison(env.request((round + 1) & 3, read_req(line.line, kNoWays)), true, "read of a line whose maintenance write failed");
    } else {
      maint_run(env, setway_cmd(DORL_MAINT_CLEAN_INV, line.line, way), {line.line}, {});
      if (writes_of(env, line.line) != 1) fail("clean-invalidate of a line cleaned before wrote memory");
    }
    env.request((round + 2) & 3, write_req(rng, line.line, kAllBytes, false, part));
    expect_poison(env.request((round + 3) & 3, read_req(line.line, part)), false, "full write over a marked line");
    const uint32_t left = DORL_FIELD(env.slice_reg(slice, kSregMarkerCount), DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);
    if (left != marked_before) fail("slice %d holds %u markers after the line was written again, %u before the failure", slice, left, marked_before);
  }
}

// a full write that hits a line whose clean failed releases its marker, so the line reads back after eviction
void test_marker_write_hit(Env& env) {
  Rng& rng = env.rng;
  no_ways_partition(env);
  for (int round = 0; round < 4; round++) {
    const int part = 20 + round;
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const uint64_t line = place(env, round & 3, write_req(rng, fresh_line(slice, set), kAllBytes, false, part), way);
    wait_idle(env);
    const uint32_t marked_before = DORL_FIELD(env.slice_reg(slice, kSregMarkerCount), DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);

    // line clean request or set-and-way clean, whose write-back fails
    env.memory->err_write = 1.0;
    if (round & 1) {
      maint_start(env, setway_cmd(DORL_MAINT_CLEAN, line, way));
      maint_wait(env, kSweepLimit, true);
    } else {
      expect_status(env.request((round + 1) & 3, op_req(Op::Clean, line, part)), Status::Ok, "clean whose write-back fails");
    }
    wait_idle(env);
    env.memory->err_write = 0;
    const uint32_t marked = DORL_FIELD(env.slice_reg(slice, kSregMarkerCount), DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);
    if (marked != marked_before + 1) fail("slice %d holds %u markers after a failed clean, %u before", slice, marked, marked_before);
    if (!held(env, (round + 2) & 3, line)) fail("line %012llx not held after its clean failed", (unsigned long long)line);

    // full write hit, then the next line of the one-way partition evicts it
    const Req rewrite = write_req(rng, line, kAllBytes, false, part);
    env.request((round + 3) & 3, rewrite);
    expect_poison(env.request(round & 3, read_req(line, part)), false, "read hit after a full write over a marked line");
    env.request((round + 1) & 3, write_req(rng, fresh_line(slice, set), kAllBytes, false, part));
    wait_idle(env);
    if (writes_of(env, line) != 2) fail("line %012llx written to memory %d times after its eviction, expected 2", (unsigned long long)line, writes_of(env, line));
    expect_memory(env, line, rewrite, false, "eviction after a full write over a marked line");
    expect_poison(env.request((round + 2) & 3, read_req(line, kNoWays)), false, "read miss after a full write over a marked line was evicted");
    const uint32_t left = DORL_FIELD(env.slice_reg(slice, kSregMarkerCount), DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);
    if (left != marked_before) fail("slice %d holds %u markers after a full write hit the marked line, %u before", slice, left, marked_before);
  }
}

// a line whose clean failed is kept clean and marked, and its corrected word is written back into the array with
// a new 1-bit pattern. the read that finds the pattern retires the way, and the step removes the clean line
// without a memory write, so the marker stays and a later read returns poison, never the stale data in memory
void test_marker_retire(Env& env) {
  Rng& rng = env.rng;
  constexpr int kSlvErr = 2;
  const int part = 14;
  const int threshold = 2;
  const int word = 0;
  no_ways_partition(env);
  must_write(env, kRegRetireThreshold, threshold, "RegRetireThreshold");
  for (int round = 0; round < 2 && !g_stop; round++) {
    const bool by_range = round == 1;
    const int slice = (2 + 5 * round) % kSlices;
    const int set = int(rng.below(kSets));
    const int way = int(rng.below(kWays));
    const Req dirty = write_req(rng, fresh_line(slice, set), kAllBytes, false, part);
    const std::string what = strf("%s clean of line %012llx in set %d way %d of slice %d, then a retirement",
                                  by_range ? "range" : "line", (unsigned long long)dirty.line, set, way, slice);
    if (!dirty_with_pattern(env, round & 3, dirty, way, 1, word)) continue;
    const uint32_t ce = env.slice_reg(slice, kSregDataCeCount);
    const uint32_t occ = occupancy(env, slice, part);
    CeTable table;
    MarkerTable markers;

    // clean whose memory write fails, with a pattern planted in the corrected word it writes back
    const uint64_t injected = Faults::get().count(kFaultData, 1);
    env.memory->write_resp_of_line[dirty.line] = kSlvErr;
    Faults::get().arm_word(kFaultData, 1, slice, word);
    if (by_range) {
      MaintCmd cmd;
      cmd.op = DORL_MAINT_CLEAN;
      cmd.scope = DORL_MAINT_RANGE;
      cmd.first = dirty.line;
      cmd.last = dirty.line;
      if (maint_start(env, cmd)) maint_wait(env, kSweepLimit, true);
    } else {
      expect_status(env.request((round + 1) & 3, op_req(Op::Clean, dirty.line, part)), Status::Ok, what.c_str());
    }
    wait_idle(env);
    Faults::get().disarm();
    table.record(set, way, threshold);
    markers.fail(dirty.line);
    if (Faults::get().count(kFaultData, 1) != injected + 1) {
      fail("%s: no 1-bit pattern reached the corrected word written back by the clean", what.c_str());
      continue;
    }
    if (env.slice_reg(slice, kSregDataCeCount) != ce + 1) {
      fail("%s: SregDataCeCount rose by %u at the clean, expected 1", what.c_str(), env.slice_reg(slice, kSregDataCeCount) - ce);
    }
    compare_ce_table(env, slice, table, (what + ", after the clean").c_str());
    if (writes_of(env, dirty.line) != 1) fail("%s: memory written %d times by the clean", what.c_str(), writes_of(env, dirty.line));
    const uint32_t held_markers = env.slice_reg(slice, kSregMarkerCount);
    if (held_markers != markers.count_reg()) {
      fail("%s: SregMarkerCount %08x after the failed clean, expected %08x", what.c_str(), held_markers, markers.count_reg());
    }

    // the read hit finds the planted word, which reaches the threshold
    const uint64_t retire_id = env.model.maint_begin(Op::CleanInv, {dirty.line}, {});
    const Done hit = env.request((round + 2) & 3, read_req(dirty.line, kNoWays));
    expect_poison(hit, false, (what + ", read that retires the way").c_str());
    if (!hit.poison && std::memcmp(hit.data.data(), dirty.data.data(), kLineBytes) != 0) {
      fail("%s: read that retires the way returned %s, expected %s", what.c_str(), hex_line(hit.data.data(), kAllBytes).c_str(),
           hex_line(dirty.data.data(), kAllBytes).c_str());
    }
    if (!table.record(set, way, threshold)) fail("%s: the model does not retire the location at the threshold", what.c_str());
    wait_retired(env, slice, table.retire_count(), hit.t_done, kRetireStepLimit);
    wait_idle(env);
    env.model.maint_end(retire_id);
    compare_ce_table(env, slice, table, (what + ", after the retirement").c_str());
    if (occupancy(env, slice, part) != occ - 1) {
      fail("%s: partition %d occupancy %u after the retirement, expected %u", what.c_str(), part, occupancy(env, slice, part), occ - 1);
    }

    // the retirement wrote nothing, so it keeps the marker
    if (writes_of(env, dirty.line) != 1) fail("%s: memory written %d times, expected only by the clean", what.c_str(), writes_of(env, dirty.line));
    const uint32_t left = env.slice_reg(slice, kSregMarkerCount);
    if (left != markers.count_reg()) fail("%s: SregMarkerCount %08x after the retirement, expected %08x", what.c_str(), left, markers.count_reg());
    const Done after = env.request((round + 3) & 3, read_req(dirty.line, kNoWays));
    expect_poison(after, markers.poisons(dirty.line), (what + ", read miss after the retirement").c_str());
    if (!after.poison && after.data == env.mem.current(dirty.line).data) {
      fail("%s: read of line %012llx returned the data memory holds, which its failed write-back left stale", what.c_str(),
           (unsigned long long)dirty.line);
    }
  }
}

// a maintenance command written in the first cycle after reset waits for initialization
void test_maint_first_access(Env& env) {
  Rng& rng = env.rng;
  env.reset_block(4);
  uint32_t status = 0;
  bool write_done = false;
  bool write_error = true;
  bool read_done = false;
  env.apb->push(true, DORL_REG_MAINT_PART, 0, nullptr);
  env.apb->push(true, DORL_REG_MAINT_CMD, DORL_MAINT_CMD(DORL_MAINT_CLEAN_INV, DORL_MAINT_PART), [&](uint32_t, bool err) {
    write_done = true;
    write_error = err;
  });
  env.apb->push(false, DORL_REG_MAINT_STATUS, 0, [&](uint32_t data, bool) {
    status = data;
    read_done = true;
  });
  env.wait_until([&] { return read_done; }, 60);
  if (!write_done || write_error) fail("RegMaintCmd write in the first cycles after reset refused or not finished");
  if (!(status & DORL_MAINT_BUSY)) fail("RegMaintStatus %08x during initialization after a command, expected busy", status);
  const uint32_t init = env.apb_read(kRegInitStatus);
  if (init & DORL_INIT_ALL) fail("initialization ended before the status read, so the case does not test the wait");
  env.wait_init();
  if (maint_wait(env, kSweepLimit) < 0) fail("maintenance written during initialization never finished");

  // reset values and ranges of the maintenance and scrub registers
  struct Reset {
    uint16_t addr;
    uint32_t value;
  };
  const Reset resets[] = {{DORL_REG_MAINT_ADDR_LO, 0},   {DORL_REG_MAINT_ADDR_HI, 0}, {DORL_REG_MAINT_LIMIT_LO, 0},
                          {DORL_REG_MAINT_LIMIT_HI, 0},  {DORL_REG_SCRUB_CTRL, 0},     {slice_addr(0, DORL_SREG_SCRUB_POS), 0},
                          {slice_addr(0, DORL_SREG_SCRUB_PASSES), 0}, {slice_addr(0, DORL_SREG_RETIRE_COUNT), 0},
                          {slice_addr(0, DORL_SREG_CE_TABLE_INFO), 0}, {slice_addr(0, DORL_SREG_CE_ENTRY(7)), 0}};
  for (const Reset& reg : resets) {
    const uint32_t value = must_read(env, reg.addr, "maintenance or RAS register");
    if (value != reg.value) fail("register %04x resets to %08x, expected %08x", reg.addr, value, reg.value);
  }
  if (env.apb_write(DORL_REG_MAINT_CMD, DORL_MAINT_CMD(0u, DORL_MAINT_PART))) fail("RegMaintCmd with op 0 accepted");
  if (env.apb_write(DORL_REG_MAINT_CMD, DORL_MAINT_CMD(DORL_MAINT_CLEAN, 3u))) fail("RegMaintCmd with scope 3 accepted");
  if (kSlices < 8 && env.apb_write(DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(uint32_t(kSlices), 0u, 0u))) fail("set-and-way slice out of range accepted");
  if (kSets < 1024 && env.apb_write(DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(0u, uint32_t(kSets), 0u))) fail("set-and-way set out of range accepted");
  if (kWays < 16 && env.apb_write(DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(0u, 0u, uint32_t(kWays)))) fail("set-and-way way out of range accepted");
  must_write(env, DORL_REG_MAINT_ADDR_LO, 0x1000, "RegMaintAddrLo");
  must_write(env, DORL_REG_MAINT_LIMIT_LO, 0x0FC0, "RegMaintLimitLo");
  if (env.apb_write(DORL_REG_MAINT_CMD, DORL_MAINT_CMD(DORL_MAINT_CLEAN, DORL_MAINT_RANGE))) fail("range with its start above its limit accepted");
  must_write(env, DORL_REG_MAINT_ADDR_LO, 0x1007F, "RegMaintAddrLo");
  if (must_read(env, DORL_REG_MAINT_ADDR_LO, "RegMaintAddrLo") != 0x10040) fail("RegMaintAddrLo keeps its unused bits");
  if (maint_busy(env)) fail("a refused command left maintenance busy");
  for (int port = 0; port < kPorts; port++) env.request(port, read_req(fresh_line(rng)));
}

// a command written while another is busy is refused, and parameters written meanwhile apply to the next one
void test_maint_second_cmd(Env& env) {
  Rng& rng = env.rng;
  const int part = 9;
  const int next_part = 10;
  no_ways_partition(env);
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  // dirty lines and slow memory writes keep the first flush busy for a while
  std::vector<uint64_t> flushed;
  std::vector<uint64_t> spared;
  for (int i = 0; i < 48; i++) flushed.push_back(fresh_line(rng));
  for (int i = 0; i < 16; i++) spared.push_back(fresh_line(rng));
  for (uint64_t line : flushed) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, part));
  for (uint64_t line : spared) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, next_part));
  wait_idle(env);
  env.memory->latency = 300;

  MaintCmd cmd;
  cmd.op = DORL_MAINT_CLEAN_INV;
  cmd.part = part;
  if (!maint_start(env, cmd)) return;
  const uint32_t running = DORL_MAINT_CMD(cmd.op, cmd.scope);
  const uint64_t model_id = env.model.maint_begin(Op::CleanInv, flushed, {});

  // one refused command of each scope, with its parameters written first
  const uint64_t first = spared[0];
  const uint32_t refused[] = {DORL_MAINT_CMD(DORL_MAINT_INV, DORL_MAINT_RANGE), DORL_MAINT_CMD(DORL_MAINT_CLEAN, DORL_MAINT_SET_WAY),
                              DORL_MAINT_CMD(DORL_MAINT_INV, DORL_MAINT_PART)};
  must_write(env, DORL_REG_MAINT_ADDR_LO, uint32_t(first << 6), "RegMaintAddrLo");
  must_write(env, DORL_REG_MAINT_ADDR_HI, uint32_t(first >> 26), "RegMaintAddrHi");
  must_write(env, DORL_REG_MAINT_LIMIT_LO, uint32_t(first << 6), "RegMaintLimitLo");
  must_write(env, DORL_REG_MAINT_LIMIT_HI, uint32_t(first >> 26), "RegMaintLimitHi");
  must_write(env, DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(uint32_t(slice_of(first)), uint32_t(set_of(first)), 0u), "RegMaintSetWay");
  must_write(env, DORL_REG_MAINT_PART, uint32_t(next_part), "RegMaintPart");
  for (uint32_t command : refused) {
    if (!maint_busy(env)) {
      fail("the first flush ended before command %08x could be written, so the case does not test refusal", command);
      break;
    }
    if (env.apb_write(DORL_REG_MAINT_CMD, command)) fail("RegMaintCmd %08x accepted while an operation was busy", command);
    const uint32_t status = must_read(env, DORL_REG_MAINT_STATUS, "RegMaintStatus");
    const uint32_t readback = must_read(env, DORL_REG_MAINT_CMD, "RegMaintCmd");
    const uint32_t irq = env.apb_read(kRegIrqStatus);
    if ((status & (DORL_MAINT_DONE | DORL_MAINT_ERROR)) || readback != running || (irq & DORL_IRQ_MAINT)) {
      fail("after refused command %08x: RegMaintStatus %08x, RegMaintCmd %08x (running %08x), RegIrqStatus %08x", command,
           status, readback, running, irq);
    }
  }
  const int64_t taken = maint_wait(env, kSweepLimit);
  env.model.maint_end(model_id);
  env.memory->latency = env.opt.mem_lat;
  if (taken < 0) fail("the first flush did not complete after refused commands");

  // the flush removed its own partition only, and wrote each dirty line back once
  for (uint64_t line : flushed) {
    if (writes_of(env, line) != 1) fail("flushed line %012llx written %d times", (unsigned long long)line, writes_of(env, line));
    if (held(env, int(line & 3), line)) fail("flushed line %012llx still held", (unsigned long long)line);
  }
  for (uint64_t line : spared) {
    if (writes_of(env, line) != 0) fail("line %012llx of partition %d written back by refused commands", (unsigned long long)line, next_part);
    if (!held(env, int(line & 3), line)) fail("line %012llx of partition %d removed by refused commands", (unsigned long long)line, next_part);
  }

  // a command alone now uses the partition written while the flush was busy
  must_write(env, DORL_REG_MAINT_CMD, DORL_MAINT_CMD(DORL_MAINT_INV, DORL_MAINT_PART), "RegMaintCmd");
  const uint64_t next_id = env.model.maint_begin(Op::Inv, spared, {});
  if (maint_wait(env, kSweepLimit) < 0) fail("invalidate of partition %d did not complete", next_part);
  env.model.maint_end(next_id);
  for (uint64_t line : spared) {
    if (held(env, int(line & 3), line)) fail("line %012llx of partition %d held after its invalidate", (unsigned long long)line, next_part);
  }

  // a second command during initialization is refused as well
  env.reset_block(4);
  must_write(env, DORL_REG_MAINT_PART, uint32_t(part), "RegMaintPart");
  must_write(env, DORL_REG_MAINT_CMD, DORL_MAINT_CMD(DORL_MAINT_CLEAN, DORL_MAINT_PART), "RegMaintCmd");
  if (env.apb_write(DORL_REG_MAINT_CMD, DORL_MAINT_CMD(DORL_MAINT_INV, DORL_MAINT_PART))) {
    fail("a second RegMaintCmd accepted while the first waited for initialization");
  }
  if (env.apb_read(kRegInitStatus) & DORL_INIT_ALL) fail("initialization ended before the second command, so the case does not test it");
  env.wait_init();
  configure(env);
  if (maint_wait(env, kSweepLimit) < 0) fail("command written during initialization did not complete");
  for (int port = 0; port < kPorts; port++) env.request(port, read_req(fresh_line(rng)));
}

// mask, limit and partition count written during a partition sweep change none of the lines it removes
void test_part_sweep_mask(Env& env) {
  Rng& rng = env.rng;
  const int part = 12;
  const int other = 13;
  const uint32_t low = (1u << (kWays / 2)) - 1;
  const uint32_t high = low << (kWays / 2);
  no_ways_partition(env);
  env.set_mask(part, low);
  env.set_mask(other, high);
  env.apb_write(kRegIrqEnable, DORL_IRQ_MAINT);

  // lines spread over every slice and a few sets filled to the whole half mask
  std::vector<uint64_t> owned;
  std::vector<uint64_t> kept;
  for (int i = 0; i < 64; i++) owned.push_back(fresh_line(rng));
  for (int round = 0; round < 3; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    for (int i = 0; i < kWays / 2; i++) owned.push_back(fresh_line(slice, set));
    for (int i = 0; i < 2; i++) kept.push_back(fresh_line(slice, set));
  }
  for (uint64_t line : owned) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, part));
  for (uint64_t line : kept) env.request(int(line & 3), write_req(rng, line, kAllBytes, false, other));
  wait_idle(env);
  std::vector<uint32_t> other_occ;
  for (int slice = 0; slice < kSlices; slice++) other_occ.push_back(occupancy(env, slice, other));

  // shrink once before the command and again while it runs, with a lower limit and partition count
  env.set_mask(part, 0x3);
  MaintCmd cmd;
  cmd.op = DORL_MAINT_CLEAN_INV;
  cmd.part = part;
  if (!maint_start(env, cmd)) return;
  const uint64_t started = g_now;
  const uint64_t model_id = env.model.maint_begin(Op::CleanInv, owned, {});
  env.run(kSets / 4);
  if (!maint_busy(env)) fail("the partition sweep ended before the mask write, so the case does not test it");
  env.set_mask(part, 0x1);
  env.set_limit(part, 1);
  must_write(env, kRegPartCount, uint32_t(part), "RegPartCount");
  env.part_count = part;
  const uint64_t waited_from = g_now;
  const int64_t waited = maint_wait(env, kSweepLimit);
  env.model.maint_end(model_id);
  const int64_t taken = waited < 0 ? -1 : waited + int64_t(waited_from - started);
  const uint64_t bound = kEmptySweepLimit + kCoveredLineCycles * owned.size() + uint64_t(env.opt.mem_lat) + 64;
  if (taken < 0 || uint64_t(taken) > bound) {
    fail("partition sweep over %zu dirty lines with live mask writes took %lld cycles, at most %llu allowed", owned.size(),
         (long long)taken, (unsigned long long)bound);
  }
  must_write(env, kRegPartCount, DORL_PART_COUNT_RESET, "RegPartCount");
  env.part_count = kParts;
  wait_idle(env);

  for (int slice = 0; slice < kSlices; slice++) {
    if (occupancy(env, slice, part) != 0) fail("slice %d holds %u lines of partition %d after its flush", slice, occupancy(env, slice, part), part);
    if (occupancy(env, slice, other) != other_occ[size_t(slice)]) fail("slice %d occupancy of partition %d changed by the flush of %d", slice, other, part);
  }
  for (uint64_t line : owned) {
    if (writes_of(env, line) != 1) fail("flushed dirty line %012llx written %d times", (unsigned long long)line, writes_of(env, line));
    if (held(env, int(line & 3), line)) fail("line %012llx of partition %d held after its flush", (unsigned long long)line, part);
  }
  for (uint64_t line : kept) {
    if (!held(env, int(line & 3), line)) fail("line %012llx of partition %d lost in the flush of %d", (unsigned long long)line, other, part);
  }

  // the values written during the sweep hold for new allocations, so one way and one line remain
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  std::vector<uint64_t> fresh;
  for (int i = 0; i < 3; i++) {
    fresh.push_back(fresh_line(slice, set));
    env.request(i, write_req(rng, fresh.back(), kAllBytes, false, part));
  }
  wait_idle(env);
  if (occupancy(env, slice, part) != 1) fail("partition %d holds %u lines at a limit of 1", part, occupancy(env, slice, part));
  if (!held(env, 3, fresh.back())) fail("last write of partition %d not held at a mask of one way", part);
  if (held(env, 0, fresh.front())) fail("first write of partition %d still held at a mask of one way and a limit of 1", part);
}

#ifdef DORL_VARIANT_RING

// A source loses its first resend, so its second resend or release takes the oldest reservation of its own
// generation. With the second grant's generation that is its own one and the lost one times out, and with the
// first grant's generation it is the lost one and the younger one times out.
void test_resend_oldest(Env& env) {
  Rng& rng = env.rng;
  const uint32_t timeout = 512;
  RingPort& port = ring(env, 0);
  env.apb_write(kRegRsvTimeout, timeout);
  env.rsv_timeout = timeout;
  env.apb_write(kRegTrkLimit, 2);
  env.trk_limit = 2;

  // the second resend is admitted or refused for data parity, with either generation
  for (int round = 0; round < 4 && !g_stop; round++) {
    const int second_kind = round % 2 == 0 ? 3 : 0;
    const bool lost_generation = round >= 2;
    const int slice = int(rng.below(kSlices));
    const uint64_t hit = fresh_line(slice, int(rng.below(kSets)));
    env.request(0, write_req(rng, hit));
    wait_idle(env);
    env.memory->latency = 250;
    const uint32_t before = env.slice_reg(slice, kSregRsvTimeoutCount);
    const uint64_t grants = port.grants;

    // the hit frees its tracker long before the miss, so the two grants are far apart
    port.refuse_plan = {2, second_kind};
    port.flip_refused = false;
    Req first = read_req(hit);
    first.src = 0;
    Req miss = read_req(fresh_line(slice, int(rng.below(kSets))));
    miss.src = 1;
    env.offer(0, first);
    env.offer(0, miss);
    for (int i = 0; i < 2; i++) {
      Req retried = read_req(fresh_line(slice, int(rng.below(kSets))));
      retried.src = 2;
      env.offer(0, retried);
    }
    env.wait_until([&] { return port.grants >= grants + 1; }, 2000);
    const uint64_t t_first = g_now;
    if (lost_generation) port.flip_generation = 1;
    env.wait_until([&] { return port.grants >= grants + 2; }, 2000);
    const uint64_t t_second = g_now;
    port.flip_generation = 0;
    if (port.grants != grants + 2 || t_second < t_first + 100 || t_second + 64 > t_first + timeout) {
      fail("grants at %llu and %llu do not bracket the test window (%llu grants)", (unsigned long long)t_first,
           (unsigned long long)t_second, (unsigned long long)(port.grants - grants));
      port.flip_refused = true;
      return;
    }

    // one reservation was used or released, so exactly the other one times out
    const char* what = second_kind == 0 ? "release" : "resend";
    const char* taken = lost_generation ? "the first grant's" : "its own";
    uint32_t counted = 0;
    while (g_now < t_first + timeout + 64 && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - before;
    if (counted != (lost_generation ? 0u : 1u)) {
      fail("%u reservations timed out %llu cycles after the first grant with the %s of %s generation", counted,
           (unsigned long long)(g_now - t_first), what, taken);
    }
    while (g_now < t_second + timeout + 64 && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - before;
    if (counted != 1) {
      fail("%u reservations timed out by %llu cycles after the second grant and the %s of %s generation, expected 1",
           counted, (unsigned long long)(g_now - t_second), what, taken);
    }
    wait_idle(env);
    env.memory->latency = env.opt.mem_lat;
    port.refuse_plan.clear();
    port.flip_refused = true;
  }
}

#endif

#ifdef DORL_VARIANT_AXI

// WUSER poisons a line only on a beat that writes bytes of it
void test_wuser_empty_beat(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 8; round++) {
    const uint64_t line = fresh_line(rng);
    env.request(round & 3, write_req(rng, line));
    const uint64_t mask = round < 4 ? 0 : (round & 1 ? 0xFFull << 32 : 0xFFull);
    expect_status(env.request((round + 1) & 3, write_req(rng, line, mask, true)), Status::Ok, "poisoned write");
    expect_poison(env.request((round + 2) & 3, read_req(line)), mask != 0,
                  mask ? "line after a poisoned beat with strobes" : "line after poisoned beats without strobes");
  }
}

#endif

namespace {

struct RasCase {
  const char* name;
  void (*run)(Env&);
  bool sweep;
};

const RasCase kRasCases[] = {
    {"marker_read_miss", test_marker_read_miss, false},
    {"reset_outputs", test_reset_outputs, true},
    {"partition_flush_stash", test_partition_flush_stash, true},
    {"hot_set_sweep", test_hot_set_sweep, true},
    {"maint_step_hold", test_maint_step_hold, true},
    {"maint_step_alone", test_maint_step_alone, true},
    {"maint_step_dirty_clean", test_maint_step_dirty_clean, true},
    {"maint_step_dirty_inv", test_maint_step_dirty_inv, true},
    {"maint_step_dirty_range", test_maint_step_dirty_range, true},
    {"scrub_ce_demand", test_scrub_ce_demand, false},
    {"ce_retire", test_ce_retire, false},
    {"lost_entry_setway", test_lost_entry_setway, false},
    {"range_marker", test_range_marker, false},
    {"reset_sweep", test_reset_sweep, true},
    {"maint_first_access", test_maint_first_access, false},
    {"maint_second_cmd", test_maint_second_cmd, false},
    {"part_sweep_mask", test_part_sweep_mask, false},
    {"setway_clean", test_setway_clean, false},
    {"maint_wb_error", test_maint_wb_error, false},
    {"marker_write_hit", test_marker_write_hit, false},
    {"marker_retire", test_marker_retire, false},
    {"maint_clean_ce", test_maint_clean_ce, false},
    {"maint_clean_ue", test_maint_clean_ue, false},
#ifdef DORL_VARIANT_RING
    {"resend_oldest", test_resend_oldest, false},
    {"ring_clean_kept", test_ring_clean_kept, false},
#endif
#ifdef DORL_VARIANT_AXI
    {"wuser_empty_beat", test_wuser_empty_beat, true},
#endif
};

}  // namespace

bool run_ras_case(Env& env, const std::string& name) {
  for (const RasCase& entry : kRasCases) {
    if (name != entry.name) continue;
    configure(env);
    entry.run(env);
    finish(env, entry.sweep);
    return true;
  }
  return false;
}

}  // namespace tb
