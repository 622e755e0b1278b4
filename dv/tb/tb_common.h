#pragma once

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "verilated.h"

namespace tb {

constexpr int clog2(uint64_t value) {
  int bits = 0;
  while ((1ull << bits) < value) bits++;
  return bits;
}

// geometry, as in dorl_pkg
#ifdef DORL_PNR
constexpr int kSlices = 1;
constexpr int kSets = 512;
constexpr int kWays = 8;
#else
constexpr int kSlices = 8;
constexpr int kSets = 1024;
constexpr int kWays = 16;
#endif
constexpr int kAddrW = 48;
constexpr int kLineBytes = 64;
constexpr int kLineAddrW = kAddrW - 6;
constexpr int kInterleaveW = kSlices > 1 ? 3 : 0;
constexpr int kSetW = clog2(kSets);
constexpr int kTagW = kLineAddrW - kInterleaveW - kSetW;
constexpr int kPorts = 4;
constexpr int kParts = 64;
constexpr int kTrk = 48;
constexpr int kSrcPerPort = 8;
constexpr int kCodeBits = 275;
constexpr int kTagEntryW = kTagW + 3 + 1 + 1 + 6;
constexpr int kTagEccW = clog2(kTagEntryW + clog2(kTagEntryW) + 1) + 1;
constexpr int kTagCodeW = kTagEntryW + kTagEccW;
constexpr int kRingReqHdrW = 144;
constexpr int kRingRspHdrW = 21;
constexpr int kLineBits = 512;
constexpr int kAxiDataW = 256;
constexpr int kAxUserW = 14;
constexpr int kMemIdW = 6;
constexpr int kNoticeDepth = 4;
constexpr int kNoticePath = kNoticeDepth + 2;
constexpr int kMarkerEntries = 16;
constexpr int kRobLines = 32;
constexpr int kMemReadIds = kTrk;
constexpr int kMemWriteIds = 32;
constexpr int kInitCycles = 2 * kSets;

constexpr uint64_t kAllBytes = ~0ull;

using LineData = std::array<uint8_t, kLineBytes>;

// line requests as the tests see them
enum class Op { Read, Write, Stash, Clean, CleanInv, Inv };

// response status as the tests see it
enum class Status { Ok, Err, MemErr };

const char* op_name(Op op);

// time and reporting
extern uint64_t g_now;
extern int g_errors;
extern bool g_stop;
extern bool g_verbose;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void note(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void debug(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string strf(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string hex_line(const uint8_t* data, uint64_t mask);

// random numbers
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed = 1) : state(0) {
    state = next() ^ seed;
    state = next() + seed * 0xD1B54A32D192ED03ull;
  }
  uint64_t next() {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t bound) { return bound ? uint32_t(next() % bound) : 0; }
  int range(int low, int high) { return low + int(below(uint32_t(high - low + 1))); }
  double uniform() { return double(next() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double probability) { return probability > 0 && uniform() < probability; }
};

uint64_t mix64(uint64_t value);

// address hash, as in dorl_pkg
inline int slice_of(uint64_t line) {
  if (kSlices == 1) return 0;
  unsigned acc = 0;
  for (int group = 0; group < kLineAddrW / 3; group++) acc ^= unsigned(line >> (3 * group)) & 7u;
  return int(acc) & (kSlices - 1);
}
inline int set_of(uint64_t line) { return int(line >> kInterleaveW) & (kSets - 1); }
inline uint64_t tag_of(uint64_t line) { return line >> (kInterleaveW + kSetW); }
uint64_t line_addr_of(int slice, int set, uint64_t tag);

// contents of memory before anything is written
LineData initial_line(uint64_t line);

// bit access to verilated signals
inline uint64_t width_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

uint64_t words_get(const uint32_t* words, int lsb, int width);
void words_set(uint32_t* words, int lsb, int width, uint64_t value);

template <class T>
inline uint64_t sig_get(const T& sig, int lsb, int width) {
  return (uint64_t(sig) >> lsb) & width_mask(width);
}
template <std::size_t N>
inline uint64_t sig_get(const VlWide<N>& sig, int lsb, int width) {
  return words_get(sig.m_storage, lsb, width);
}
template <class T>
inline void sig_set(T& sig, int lsb, int width, uint64_t value) {
  const uint64_t mask = width_mask(width) << lsb;
  sig = T((uint64_t(sig) & ~mask) | ((value << lsb) & mask));
}
template <std::size_t N>
inline void sig_set(VlWide<N>& sig, int lsb, int width, uint64_t value) {
  words_set(sig.m_storage, lsb, width, value);
}
template <std::size_t N>
inline void sig_get_bytes(const VlWide<N>& sig, int lsb, uint8_t* out, int count) {
  for (int i = 0; i < count; i++) out[i] = uint8_t(words_get(sig.m_storage, lsb + 8 * i, 8));
}
template <std::size_t N>
inline void sig_set_bytes(VlWide<N>& sig, int lsb, const uint8_t* in, int count) {
  for (int i = 0; i < count; i++) words_set(sig.m_storage, lsb + 8 * i, 8, in[i]);
}

inline int popcount64(uint64_t value) { return __builtin_popcountll(value); }

}  // namespace tb
