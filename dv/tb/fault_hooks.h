#pragma once

#include "tb_common.h"

namespace tb {

enum FaultKind { kFaultNone = 0, kFaultData = 1, kFaultTag = 2, kFaultBuffer = 3 };

struct RamInfo {
  std::string path;
  unsigned kind = 0;
  unsigned depth = 0;
  unsigned width = 0;
  int slice = -1;
  int port = -1;
  int bank = -1;
  int word = -1;
  uint64_t writes = 0;
};

struct Injection {
  unsigned ram = 0;
  unsigned addr = 0;
  int kind = 0;
  int bits = 0;
  int slice = -1;
  int port = -1;
  int set = -1;
  int word = -1;
  uint64_t t_start = 0;
  uint64_t t_end = ~0ull;
  int event = -1;
};

// a poisoned line that only an uncorrectable pattern can explain
struct PoisonEvent {
  int slice = -1;
  int port = -1;
  uint64_t time = 0;
  uint64_t line = 0;
  int injection = -1;
};

class Faults {
 public:
  static Faults& get();

  void set_random(int kind, int bits, double rate, uint64_t seed);
  void arm(int kind, int bits, int slice, int count);
  void arm_word(int kind, int bits, int slice, int word);
  void stick(int slice, int bit);
  void disarm();
  void reset();

  unsigned register_ram(const char* path, unsigned kind, unsigned depth, unsigned width);
  unsigned write_hook(unsigned id, unsigned addr, unsigned* positions);

  bool bind_poison(int slice, int port, uint64_t line, uint64_t t_to);
  bool tag_lost(int slice, int set, uint64_t t_to) const;
  bool any_uncorrectable(int slice) const;

  uint64_t count(int kind, int bits) const { return injected_[kind & 3][bits & 3]; }
  uint64_t count_slice(int kind, int bits, int slice) const;
  uint64_t live(int kind, int bits) const;
  uint64_t live_words(int kind, int bits) const;
  uint64_t explained() const { return events_.size(); }
  const Injection* last() const { return log_.empty() ? nullptr : &log_.back(); }
  const std::vector<RamInfo>& rams() const { return rams_; }
  void print_rams() const;
  int rams_of_kind(unsigned kind) const;

 private:
  int classify(const RamInfo& ram) const;
  bool explains(const Injection& injection, const PoisonEvent& event) const;
  bool assign(int event, std::vector<bool>& visited);
  int set_of_write(const RamInfo& ram, unsigned addr) const;
  void choose(const RamInfo& ram, int bits, int word, unsigned* positions);

  std::vector<RamInfo> rams_;
  std::vector<Injection> log_;
  std::vector<PoisonEvent> events_;
  std::unordered_map<uint64_t, size_t> live_;
  Rng rng_{7};
  int random_kind_ = kFaultNone;
  int random_bits_ = 0;
  double random_rate_ = 0;
  int armed_kind_ = kFaultNone;
  int armed_bits_ = 0;
  int armed_slice_ = -1;
  int armed_count_ = 0;
  int armed_skip_ = 0;
  int armed_word_ = -1;
  int stuck_slice_ = -1;
  int stuck_bit_ = -1;
  bool stuck_armed_ = false;
  uint64_t stuck_key_ = ~0ull;
  uint64_t injected_[4][4] = {};
};

}  // namespace tb
