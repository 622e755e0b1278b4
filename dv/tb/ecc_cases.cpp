#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"
#include "tests.h"

namespace tb {

namespace {

struct SliceCounts {
  uint32_t ce = 0;
  uint32_t ue = 0;
};

SliceCounts slice_counts(Env& env, int slice) {
  SliceCounts counts;
  counts.ce = env.slice_reg(slice, kSregDataCeCount);
  counts.ue = env.slice_reg(slice, kSregDataUeCount);
  return counts;
}

void clear_logs(Env& env, int slice) {
  const uint16_t base = uint16_t(kRegSliceBase + kRegSliceStride * slice);
  env.apb_write(uint16_t(base + kSregErrLogInfo), DORL_ERR_LOG_VALID);
  env.apb_write(uint16_t(base + kSregUeAddrHi), DORL_UE_ADDR_VALID);
}

uint64_t ue_address(Env& env, int slice, uint32_t& hi) {
  hi = env.slice_reg(slice, kSregUeAddrHi);
  const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
  return (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
         (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
}

// the logged word is checked against the RAM the pattern went to, and stands in for it only where the RAM
// name gives no word
int logged_word(Env& env, int slice, uint64_t line, const char* what) {
  const uint32_t info = env.slice_reg(slice, kSregErrLogInfo);
  if (!(info & DORL_ERR_LOG_VALID)) {
    fail("%s: SregErrLogInfo %08x of slice %d not valid after the error was read", what, info, slice);
    return -1;
  }
  const uint32_t set = DORL_FIELD(info, DORL_ERR_LOG_SET_LSB, DORL_ERR_LOG_SET_W);
  if (set != uint32_t(set_of(line))) fail("%s: SregErrLogInfo %08x logs set %u, the line is in set %d", what, info, set, set_of(line));
  return (info & DORL_ERR_LOG_WORD) ? 1 : 0;
}

}  // namespace

// one word of a clean line carries the pattern, and the line is read as a hit
void test_ecc_line_word(Env& env) {
  Rng& rng = env.rng;
  int round = 0;
  for (int bits : {3, 1, 2}) {
    int words_seen[2] = {0, 0};
    for (int word = 0; word < 2; word++, round++) {
      const int slice = round % kSlices;
      const uint64_t line = fresh_line(slice, int(rng.below(kSets)));
      const std::string what = strf("%d-bit error in word %d of clean line %012llx", bits, word, (unsigned long long)line);
      wait_idle(env);
      clear_logs(env, slice);
      const SliceCounts before = slice_counts(env, slice);
      const uint64_t injected = Faults::get().count(kFaultData, bits);

      Faults::get().arm_word(kFaultData, bits, slice, word);
      env.request(round & 3, read_req(line));
      wait_idle(env);
      Faults::get().disarm();
      if (Faults::get().count(kFaultData, bits) != injected + 1) {
        fail("%s: the fill wrote fewer data words than the pattern needs", what.c_str());
        continue;
      }
      const Injection* pattern = Faults::get().last();
      note("%s: ram %s address %u at cycle %llu", what.c_str(), Faults::get().rams()[pattern->ram].path.c_str(),
           pattern->addr, (unsigned long long)pattern->t_start);

      const Done hit = env.request((round + 1) & 3, read_req(line));
      const SliceCounts after = slice_counts(env, slice);
      expect_status(hit, Status::Ok, what.c_str());
      expect_poison(hit, bits == 3, what.c_str());
      const uint32_t ce = after.ce - before.ce;
      const uint32_t ue = after.ue - before.ue;
      if (bits == 3 && (ue != 1 || ce != 0)) {
        fail("%s: read counted %u uncorrectable and %u corrected words, expected 1 and 0", what.c_str(), ue, ce);
      }
      if (bits < 3 && (ce != 1 || ue != 0)) {
        fail("%s: read counted %u corrected and %u uncorrectable words, expected 1 and 0", what.c_str(), ce, ue);
      }
      const int logged = logged_word(env, slice, line, what.c_str());
      if (pattern->word >= 0 && logged >= 0 && logged != pattern->word) {
        fail("%s: SregErrLogInfo names word %d, the pattern is in word %d", what.c_str(), logged, pattern->word);
      }
      const int hit_word = pattern->word >= 0 ? pattern->word : logged;
      if (hit_word >= 0) words_seen[hit_word]++;
      if (bits == 3) {
        uint32_t hi = 0;
        const uint64_t address = ue_address(env, slice, hi);
        if (!(hi & DORL_UE_ADDR_VALID) || address != (line << 6)) {
          fail("%s: SregUeAddrHi %08x with address %012llx, expected the line address", what.c_str(), hi,
               (unsigned long long)address);
        }
      }

      // the corrected word was written back, so a second read finds nothing to count
      const Done again = env.request((round + 2) & 3, read_req(line));
      expect_poison(again, bits == 3, (what + ", read again").c_str());
      const SliceCounts last = slice_counts(env, slice);
      if (bits < 3 && last.ce != after.ce) {
        fail("%s: a second read counted %u more corrected words", what.c_str(), last.ce - after.ce);
      }
      env.request((round + 3) & 3, write_req(rng, line));
      expect_poison(env.request(round & 3, read_req(line)), false, (what + ", after a full write").c_str());
    }
    if (words_seen[0] != 1 || words_seen[1] != 1) {
      fail("%d-bit errors went into word 0 %d times and word 1 %d times, expected once each", bits, words_seen[0],
           words_seen[1]);
    }
  }
}

namespace {

// lines spread over every slice with no set holding more lines than it has ways, so nothing is evicted
void fitting_pool(Env& env, AddrPool& pool, int count) {
  const int per_set = kWays * 3 / 4;
  std::unordered_map<uint64_t, int> used;
  uint64_t tag = 0x50000;
  while (int(pool.lines.size()) < count) {
    const int slice = int(env.rng.below(kSlices));
    const int set = int(env.rng.below(kSets));
    int& lines = used[(uint64_t(slice) << 32) | uint64_t(set)];
    if (lines >= per_set) continue;
    lines++;
    pool.lines.push_back(line_addr_of(slice, set, tag++));
  }
}

}  // namespace

// A word that nothing reads is never corrected, so the traffic here evicts and invalidates nothing. Every
// pattern then either is overwritten or sits in a valid line that the final read-back reaches.
void measure_ecc_words(Env& env) {
  const int bits = env.opt.inject_bits;
  if (env.opt.inject_kind != kFaultData) {
    fail("the word count needs data patterns (--inject data:Nbit:RATE)");
    return;
  }
  AddrPool pool;
  fitting_pool(env, pool, kSlices * kSets);
  traffic_on(env, &pool);
  for (Traffic& traffic : env.traffic) {
    fill_mix(traffic, 0.4, 0.25, 0.2, 0.08, 0.07, 0, 0);
    traffic.load = 1.0;
    traffic.poison = 0;
    traffic.max_pending = 32;
  }
  run_traffic(env, env.opt.cycles, false);
  env.drain(kDrainLimit);

  const Faults& faults = Faults::get();
  const uint64_t events_before = faults.explained();
  const uint64_t live_before = faults.live(kFaultData, bits);
  sweep(env, SIZE_MAX);
  env.drain(kDrainLimit);

  const uint64_t injected = faults.count(kFaultData, bits);
  const uint64_t ce = env.slice_sum(kSregDataCeCount);
  const uint64_t ue = env.slice_sum(kSregDataUeCount);
  const uint64_t left = faults.live(kFaultData, bits);
  const uint64_t poisoned = faults.explained();
  note("%d-bit patterns: %llu injected, %llu in place before the read-back and %llu after it, %llu lines poisoned "
       "(%llu in the read-back), %llu words counted corrected and %llu uncorrectable",
       bits, (unsigned long long)injected, (unsigned long long)live_before, (unsigned long long)left,
       (unsigned long long)poisoned, (unsigned long long)(poisoned - events_before), (unsigned long long)ce,
       (unsigned long long)ue);
  std::printf("measure ecc_words_%dbit_injected %llu words\n", bits, (unsigned long long)injected);
  std::printf("measure ecc_words_%dbit_corrected %llu words\n", bits, (unsigned long long)ce);
  std::printf("measure ecc_words_%dbit_uncorrectable %llu words\n", bits, (unsigned long long)ue);
  if (injected < env.opt.min_words) {
    fail("%llu %d-bit patterns injected, fewer than %llu", (unsigned long long)injected, bits,
         (unsigned long long)env.opt.min_words);
  }

  if (bits < 3) {
    if (left) fail("%llu words with a %d-bit error were still in the array after every line was read", (unsigned long long)left, bits);
    if (ue) fail("%llu words counted uncorrectable with only %d-bit patterns", (unsigned long long)ue, bits);
    if (ce == 0 || ce > injected) fail("%llu words counted corrected for %llu injected", (unsigned long long)ce, (unsigned long long)injected);
  } else {
    if (ce) fail("%llu words with three bit errors counted corrected", (unsigned long long)ce);
    const uint64_t rows = faults.live_words(kFaultData, 3);
    if (poisoned < rows) {
      fail("%llu lines poisoned, but %llu array rows still hold a 3-bit pattern after every line was read",
           (unsigned long long)poisoned, (unsigned long long)rows);
    }
    if (ue < poisoned) fail("%llu words counted uncorrectable for %llu poisoned lines", (unsigned long long)ue, (unsigned long long)poisoned);
  }
}

namespace {

// nothing counted, logged or signalled since the logs and the UE status were cleared
// A step that finds something takes the counts again and clears the logs and status, so that the next step is
// judged on its own and not failed for what an earlier one did.
void expect_quiet(Env& env, int slice, SliceCounts& counted, const std::string& when) {
  bool quiet = true;
  const SliceCounts now = slice_counts(env, slice);
  if (now.ue != counted.ue || now.ce != counted.ce) {
    fail("%s: slice %d SregDataUeCount %u and SregDataCeCount %u, expected %u and %u", when.c_str(), slice, now.ue,
         now.ce, counted.ue, counted.ce);
    quiet = false;
  }
  const uint32_t info = env.slice_reg(slice, kSregErrLogInfo);
  if (info) {
    fail("%s: slice %d SregErrLogInfo %08x, expected 0 after it was cleared", when.c_str(), slice, info);
    quiet = false;
  }
  uint32_t hi = 0;
  const uint64_t address = ue_address(env, slice, hi);
  if (hi || address) {
    fail("%s: slice %d SregUeAddrHi %08x with address %012llx, expected 0 after it was cleared", when.c_str(), slice,
         hi, (unsigned long long)address);
    quiet = false;
  }
  const uint32_t status = env.apb_read(kRegIrqStatus);
  if (status & DORL_IRQ_UE) {
    fail("%s: RegIrqStatus %08x, expected the UE bit clear", when.c_str(), status);
    quiet = false;
  }
  env.run(3);
  if (env.top->irq_ue_o) {
    fail("%s: irq_ue_o high with the UE status cleared", when.c_str());
    quiet = false;
  }
  if (quiet) return;
  counted = now;
  clear_logs(env, slice);
  env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
}

// a read miss fills the line with a 3-bit pattern in one word, false when the fill did not take it
bool fill_with_pattern(Env& env, int port, uint64_t line, int slice, int word, const std::string& what, Done& read,
                       Injection& pattern) {
  const uint64_t injected = Faults::get().count(kFaultData, 3);
  Faults::get().arm_word(kFaultData, 3, slice, word);
  read = env.request(port, read_req(line));
  wait_idle(env);
  Faults::get().disarm();
  if (Faults::get().count(kFaultData, 3) != injected + 1) {
    fail("%s: the fill wrote fewer data words than the pattern needs", what.c_str());
    return false;
  }
  pattern = *Faults::get().last();
  if (pattern.word >= 0 && pattern.word != word) fail("%s: the pattern went into word %d", what.c_str(), pattern.word);
  return true;
}

}  // namespace

// one uncorrectable word in a clean line is counted by the first read, and then partial write hits on either word,
// reads, a clean or an eviction meet it again in a poisoned line, so they return poison without a further count
void test_ecc_rmw_poisoned(Env& env) {
  Rng& rng = env.rng;
  env.apb_write(kRegIrqEnable, DORL_IRQ_UE);
  for (int round = 0; round < 4; round++) {
    // bad word, write order and ending by round
    const int slice = round % kSlices;
    const int word = round & 1;
    const bool bad_first = !(round & 2);
    const bool evict = ((round ^ (round >> 1)) & 1) != 0;
    const int set = int(rng.below(kSets));
    const uint64_t line = fresh_line(slice, set);
    const std::string what = strf("3-bit error in word %d of line %012llx", word, (unsigned long long)line);

    // fill with the pattern in one word
    wait_idle(env);
    clear_logs(env, slice);
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    const SliceCounts before = slice_counts(env, slice);
    Done fill;
    Injection pattern;
    if (!fill_with_pattern(env, round & 3, line, slice, word, what, fill, pattern)) continue;
    const int fills = reads_of(env, line);

    // first read counts, logs and signals the word
    const Done first = env.request((round + 1) & 3, read_req(line));
    expect_status(first, Status::Ok, what.c_str());
    expect_poison(first, true, (what + ", first read").c_str());
    SliceCounts counted = slice_counts(env, slice);
    if (counted.ue != before.ue + 1 || counted.ce != before.ce) {
      fail("%s: first read counted %u uncorrectable and %u corrected words, expected 1 and 0", what.c_str(),
           counted.ue - before.ue, counted.ce - before.ce);
    }
    const uint32_t info = env.slice_reg(slice, kSregErrLogInfo);
    if (!(info & DORL_ERR_LOG_VALID) || (info & DORL_ERR_LOG_OVERFLOW) ||
        DORL_FIELD(info, DORL_ERR_LOG_CLASS_LSB, DORL_ERR_LOG_CLASS_W) != DORL_ERR_DATA_UE ||
        bool(info & DORL_ERR_LOG_WORD) != bool(word) ||
        DORL_FIELD(info, DORL_ERR_LOG_SOURCE_LSB, DORL_ERR_LOG_SOURCE_W) != DORL_ERR_SRC_REQUEST ||
        DORL_FIELD(info, DORL_ERR_LOG_SET_LSB, DORL_ERR_LOG_SET_W) != uint32_t(set)) {
      fail("%s: SregErrLogInfo %08x after the first read, expected an uncorrectable word %d in set %d found by a request",
           what.c_str(), info, word, set);
    }
    uint32_t hi = 0;
    const uint64_t address = ue_address(env, slice, hi);
    if (!(hi & DORL_UE_ADDR_VALID) || address != (line << 6)) {
      fail("%s: SregUeAddrHi %08x with address %012llx after the first read, expected the line address", what.c_str(),
           hi, (unsigned long long)address);
    }
    if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_UE)) fail("%s: UE status not set by the first read", what.c_str());
    env.run(3);
    if (!env.top->irq_ue_o) fail("%s: irq_ue_o low after the first read with the UE interrupt enabled", what.c_str());

    clear_logs(env, slice);
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    expect_quiet(env, slice, counted, what + ", after the logs and the UE status were cleared");

    // the read-modify-writes must meet the stored pattern, or the case shows nothing
    const Injection* stored = Faults::get().last();
    if (stored->t_start != pattern.t_start || stored->t_end != ~0ull) {
      fail("%s: the pattern left the array before the first partial write, so no partial write can meet it", what.c_str());
    }

    // partial write hits on the bad word and on the other word, each followed by a read
    for (int step = 0; step < 2; step++) {
      const bool bad = (step == 0) == bad_first;
      const int target = bad ? word : 1 - word;
      const uint64_t mask = 0xFFull << (32 * target + 8 * int(rng.below(4)));
      const bool in_place = Faults::get().last()->t_end == ~0ull;
      const std::string when = strf("%s, partial write to word %d with the pattern %s", what.c_str(), target,
                                    in_place ? "in the array" : "overwritten");
      note("%s at cycle %llu", when.c_str(), (unsigned long long)g_now);
      expect_status(env.request((round + 2 + step) & 3, write_req(rng, line, mask)), Status::Ok, when.c_str());
      wait_idle(env);
      expect_quiet(env, slice, counted, when);
      const Done read = env.request((round + 3 + step) & 3, read_req(line));
      expect_poison(read, true, (when + ", read after it").c_str());
      expect_quiet(env, slice, counted, when + ", read after it");
      if (reads_of(env, line) != fills) fail("%s: line read from memory, so the write or the read missed", when.c_str());
    }

    // clean or eviction writes the line back with WUSER
    const int writes = writes_of(env, line);
    const std::string ending = what + (evict ? ", eviction" : ", clean");
    if (evict) {
      for (int i = 0; i < 4 * kWays && writes_of(env, line) == writes; i++) {
        env.request(i & 3, write_req(rng, fresh_line(slice, set)));
      }
    } else {
      expect_status(env.request(round & 3, op_req(Op::Clean, line)), Status::Ok, ending.c_str());
    }
    wait_idle(env);
    if (writes_of(env, line) != writes + 1) {
      fail("%s: line written to memory %d times, expected once", ending.c_str(), writes_of(env, line) - writes);
    } else if (!env.mem.current(line).poison) {
      fail("%s: the write-back reached memory with WUSER clear", ending.c_str());
    }
    expect_quiet(env, slice, counted, ending);
    expect_poison(env.request((round + 1) & 3, read_req(line)), true, (ending + ", read after it").c_str());
    expect_quiet(env, slice, counted, ending + ", read after it");
    if (!evict && reads_of(env, line) != fills) fail("%s: the kept line was read from memory", ending.c_str());

    // the end of the run ties the UE status to the count, so the count is cleared with the status
    env.apb_write(uint16_t(kRegSliceBase + kRegSliceStride * slice + kSregDataUeCount), 0);
  }
}

// A partial write hit merges into the uncorrectable word of a clean line that is not poisoned yet. The poison that
// half of the writes carry does not make the line already poisoned, so the read-modify-write counts, logs and
// signals the word once either way.
void test_ecc_rmw_poison_carry(Env& env) {
  Rng& rng = env.rng;
  env.apb_write(kRegIrqEnable, DORL_IRQ_UE);
  std::set<uint64_t> sets_used;
  for (int round = 0; round < 8; round++) {
    // poison, bad word and place by round
    const bool carry = !(round & 2);
    const int word = round & 1;
    const int slice = (3 * round) % kSlices;
    int set = int(rng.below(kSets));
    while (!sets_used.insert((uint64_t(slice) << 32) | uint64_t(set)).second) set = int(rng.below(kSets));
    const uint64_t line = fresh_line(slice, set);
    const std::string what = strf("3-bit error in word %d of line %012llx, partial write %s poison", word,
                                  (unsigned long long)line, carry ? "with" : "without");

    // fill with the pattern in one word
    wait_idle(env);
    clear_logs(env, slice);
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    SliceCounts counted = slice_counts(env, slice);
    Done fill;
    Injection pattern;
    if (!fill_with_pattern(env, round & 3, line, slice, word, what, fill, pattern)) continue;
    expect_poison(fill, false, (what + ", read miss").c_str());
    const int fills = reads_of(env, line);
    expect_quiet(env, slice, counted, what + ", after the fill");
    if (Faults::get().last()->t_start != pattern.t_start || Faults::get().last()->t_end != ~0ull) {
      fail("%s: the pattern left the array before the partial write, so the write cannot meet it", what.c_str());
    }

    // partial write into the bad word
    const uint64_t mask = 0xFFull << (32 * word + 8 * int(rng.below(4)));
    note("%s, mask %016llx at cycle %llu", what.c_str(), (unsigned long long)mask, (unsigned long long)g_now);
    const Done write = env.request((round + 1) & 3, write_req(rng, line, mask, carry));
    const std::string when = strf("%s (cycles %llu to %llu)", what.c_str(), (unsigned long long)write.t_issue,
                                  (unsigned long long)write.t_done);
    expect_status(write, Status::Ok, when.c_str());
    wait_idle(env);
    if (reads_of(env, line) != fills) fail("%s: line read from memory, so the write missed", when.c_str());

    // counted, logged and signalled once
    const SliceCounts after = slice_counts(env, slice);
    if (after.ue != counted.ue + 1 || after.ce != counted.ce) {
      fail("%s: the write counted %u uncorrectable and %u corrected words, expected 1 and 0", when.c_str(),
           after.ue - counted.ue, after.ce - counted.ce);
    }
    const uint32_t info = env.slice_reg(slice, kSregErrLogInfo);
    if (!(info & DORL_ERR_LOG_VALID) || (info & DORL_ERR_LOG_OVERFLOW) ||
        DORL_FIELD(info, DORL_ERR_LOG_CLASS_LSB, DORL_ERR_LOG_CLASS_W) != DORL_ERR_DATA_UE ||
        bool(info & DORL_ERR_LOG_WORD) != bool(word) ||
        DORL_FIELD(info, DORL_ERR_LOG_SOURCE_LSB, DORL_ERR_LOG_SOURCE_W) != DORL_ERR_SRC_REQUEST ||
        DORL_FIELD(info, DORL_ERR_LOG_WAY_LSB, DORL_ERR_LOG_WAY_W) != 0 ||
        DORL_FIELD(info, DORL_ERR_LOG_SET_LSB, DORL_ERR_LOG_SET_W) != uint32_t(set)) {
      fail("%s: SregErrLogInfo %08x, expected an uncorrectable word %d in way 0 of set %d found by a request",
           when.c_str(), info, word, set);
    }
    uint32_t hi = 0;
    const uint64_t address = ue_address(env, slice, hi);
    if (!(hi & DORL_UE_ADDR_VALID) || address != (line << 6)) {
      fail("%s: SregUeAddrHi %08x with address %012llx, expected the line address", when.c_str(), hi,
           (unsigned long long)address);
    }
    if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_UE)) fail("%s: UE status not set by the write", when.c_str());
    env.run(3);
    if (!env.top->irq_ue_o) fail("%s: irq_ue_o low after the write with the UE interrupt enabled", when.c_str());

    counted = after;
    clear_logs(env, slice);
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    expect_quiet(env, slice, counted, what + ", after the logs and the UE status were cleared");

    // reads of the poisoned line find the word without a further count
    for (int read = 0; read < 2; read++) {
      const std::string step = strf("%s, read %d after the write", what.c_str(), read + 1);
      const Done done = env.request((round + 2 + read) & 3, read_req(line));
      expect_status(done, Status::Ok, step.c_str());
      expect_poison(done, true, step.c_str());
      expect_quiet(env, slice, counted, step);
      if (reads_of(env, line) != fills) fail("%s: line read from memory, so the read missed", step.c_str());
    }

    // the write left the line dirty, so a clean writes it back with WUSER
    const int writes = writes_of(env, line);
    const std::string ending = what + ", clean";
    expect_status(env.request(round & 3, op_req(Op::Clean, line)), Status::Ok, ending.c_str());
    wait_idle(env);
    if (writes_of(env, line) != writes + 1) {
      fail("%s: line written to memory %d times, expected once", ending.c_str(), writes_of(env, line) - writes);
    } else if (!env.mem.current(line).poison) {
      fail("%s: the write-back reached memory with WUSER clear", ending.c_str());
    }
    expect_quiet(env, slice, counted, ending);

    // the end of the run ties the UE status to the count, so the count is cleared with the status
    env.apb_write(uint16_t(kRegSliceBase + kRegSliceStride * slice + kSregDataUeCount), 0);
  }
}

}  // namespace tb
