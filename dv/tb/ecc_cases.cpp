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
        const uint32_t hi = env.slice_reg(slice, kSregUeAddrHi);
        const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
        const uint64_t address = (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
                                 (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
        if (!(hi & DORL_UE_ADDR_VALID) || address != (line << 6)) {
          fail("%s: SregUeAddr %08x %08x, expected the line address", what.c_str(), hi, lo);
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

}  // namespace tb
