#include "fault_hooks.h"

#include <cctype>

#if __has_include("Vdorl_top__Dpi.h")
#include "Vdorl_top__Dpi.h"
#endif

namespace tb {

namespace {

// index of the first "name[n]" or "name_n" scope whose name contains the word
int scope_index(const std::string& path, const char* word) {
  size_t start = 0;
  while (start <= path.size()) {
    size_t end = path.find('.', start);
    if (end == std::string::npos) end = path.size();
    std::string scope = path.substr(start, end - start);
    std::string lower = scope;
    for (char& c : lower) c = char(std::tolower(static_cast<unsigned char>(c)));
    if (lower.find(word) != std::string::npos) {
      size_t open = scope.rfind('[');
      if (open != std::string::npos) return std::atoi(scope.c_str() + open + 1);
      size_t digits = scope.size();
      while (digits > 0 && std::isdigit(static_cast<unsigned char>(scope[digits - 1]))) digits--;
      if (digits < scope.size()) return std::atoi(scope.c_str() + digits);
    }
    start = end + 1;
  }
  return -1;
}

}  // namespace

Faults& Faults::get() {
  static Faults faults;
  return faults;
}

void Faults::set_random(int kind, int bits, double rate, uint64_t seed) {
  random_kind_ = kind;
  random_bits_ = bits;
  random_rate_ = rate;
  rng_ = Rng(seed ^ 0xFA17ull);
}

void Faults::arm(int kind, int bits, int slice, int count) {
  armed_kind_ = kind;
  armed_bits_ = bits;
  armed_slice_ = slice;
  armed_count_ = count;
  armed_skip_ = 0;
  armed_word_ = -1;
}

// one pattern in one word of the next line written to the slice, found by the name of its RAM, by its place
// in a row of two codewords, or else by the order of the writes
void Faults::arm_word(int kind, int bits, int slice, int word) {
  arm(kind, bits, slice, 1);
  armed_skip_ = word;
  armed_word_ = word;
}

void Faults::stick(int slice, int bit) {
  stuck_slice_ = slice;
  stuck_bit_ = bit;
  stuck_armed_ = true;
  stuck_key_ = ~0ull;
}

void Faults::disarm() {
  armed_count_ = 0;
  armed_skip_ = 0;
  armed_word_ = -1;
  stuck_bit_ = -1;
  stuck_armed_ = false;
  stuck_key_ = ~0ull;
}

// the arrays are discarded by reset, so no earlier pattern can be read again
void Faults::reset() {
  log_.clear();
  events_.clear();
  live_.clear();
  stuck_key_ = ~0ull;
  if (stuck_bit_ >= 0) stuck_armed_ = true;
}

unsigned Faults::register_ram(const char* path, unsigned kind, unsigned depth, unsigned width) {
  RamInfo ram;
  ram.path = path ? path : "";
  ram.kind = kind;
  ram.depth = depth;
  ram.width = width;
  ram.slice = scope_index(ram.path, "slice");
  if (kSlices == 1 && ram.path.find("slice") != std::string::npos) ram.slice = 0;
  ram.port = ram.slice < 0 ? scope_index(ram.path, "port") : -1;
  ram.bank = scope_index(ram.path, "bank");
  ram.word = scope_index(ram.path, "word");
  rams_.push_back(ram);
  return unsigned(rams_.size() - 1);
}

int Faults::classify(const RamInfo& ram) const {
  if (ram.kind == 1) return kFaultData;
  if (ram.kind == 2) return kFaultTag;
  if (ram.width >= unsigned(kCodeBits) && ram.width % kCodeBits == 0) return kFaultBuffer;
  return kFaultNone;
}

int Faults::set_of_write(const RamInfo& ram, unsigned addr) const {
  if (ram.depth == unsigned(kSets)) return int(addr);
  if (ram.depth * 2 == unsigned(kSets) && ram.bank >= 0) return int(addr * 2 + unsigned(ram.bank & 1));
  return -1;
}

// distinct positions inside one codeword or one tag entry
void Faults::choose(const RamInfo& ram, int bits, int word, unsigned* positions) {
  unsigned base = 0;
  unsigned span = ram.width;
  const int kind = classify(ram);
  if (kind == kFaultTag && ram.width > unsigned(kTagCodeW) && ram.width % kTagCodeW == 0) {
    base = rng_.below(ram.width / kTagCodeW) * kTagCodeW;
    span = kTagCodeW;
  } else if (kind != kFaultTag && ram.width > unsigned(kCodeBits) && ram.width % kCodeBits == 0) {
    const unsigned words = ram.width / kCodeBits;
    base = (word >= 0 ? unsigned(word) % words : rng_.below(words)) * kCodeBits;
    span = kCodeBits;
  }
  for (int i = 0; i < bits; i++) {
    unsigned pos;
    bool repeat;
    do {
      pos = base + rng_.below(span);
      repeat = false;
      for (int j = 0; j < i; j++) repeat |= positions[j] == pos;
    } while (repeat);
    positions[i] = pos;
  }
}

unsigned Faults::write_hook(unsigned id, unsigned addr, unsigned* positions) {
  if (id >= rams_.size()) return 0;
  RamInfo& ram = rams_[id];
  ram.writes++;
  const uint64_t key = (uint64_t(id) << 32) | addr;
  auto live = live_.find(key);
  if (live != live_.end()) {
    log_[live->second].t_end = g_now;
    live_.erase(live);
  }

  const int kind = classify(ram);
  int bits = 0;
  if (kind == kFaultTag && stuck_bit_ >= 0) {
    if (stuck_armed_ && (stuck_slice_ < 0 || ram.slice == stuck_slice_)) {
      stuck_key_ = key;
      stuck_armed_ = false;
    }
    if (key == stuck_key_) {
      positions[0] = unsigned(stuck_bit_) % ram.width;
      injected_[kFaultTag][1]++;
      return 1;
    }
  }
  const bool armed = armed_count_ > 0 && kind == armed_kind_ && (armed_slice_ < 0 || ram.slice == armed_slice_);
  bool take = armed;
  if (armed && armed_word_ >= 0 && ram.word >= 0) {
    take = ram.word == armed_word_;
  } else if (armed && armed_skip_ > 0 && ram.width < 2u * unsigned(kCodeBits)) {
    armed_skip_--;
    take = false;
  }
  int word = -1;
  if (take) {
    bits = armed_bits_;
    word = armed_word_;
    armed_count_--;
  } else if (kind != kFaultNone && kind == random_kind_ && rng_.chance(random_rate_)) {
    bits = random_bits_;
  }
  if (bits <= 0) return 0;

  choose(ram, bits, word, positions);
  Injection injection;
  injection.ram = id;
  injection.addr = addr;
  injection.kind = kind;
  injection.bits = bits;
  injection.slice = ram.slice;
  injection.port = ram.port;
  injection.set = kind == kFaultTag ? set_of_write(ram, addr) : -1;
  injection.word = ram.word >= 0 ? ram.word : (ram.width >= 2u * unsigned(kCodeBits) ? int(positions[0] / kCodeBits) : -1);
  injection.t_start = g_now;
  live_[key] = log_.size();
  log_.push_back(injection);
  injected_[kind][bits]++;
  debug("inject %d bit(s) kind %d ram %u (%s) addr %u at %u %u %u", bits, kind, id, ram.path.c_str(), addr, positions[0],
        bits > 1 ? positions[1] : 0, bits > 2 ? positions[2] : 0);
  return unsigned(bits);
}

// a poisoned line at a port or on a memory write may be explained by one uncorrectable pattern
// a pattern in a slice explains only lines of that slice, and one in a port buffer only reads of that port
bool Faults::explains(const Injection& injection, const PoisonEvent& event) const {
  if (injection.t_start > event.time) return false;
  const bool uncorrectable = (injection.kind == kFaultData && injection.bits >= 3) || injection.kind == kFaultBuffer;
  if (!uncorrectable) return false;
  if (injection.slice >= 0) return injection.slice == event.slice;
  return injection.port < 0 || injection.port == event.port;
}

bool Faults::assign(int event, std::vector<bool>& visited) {
  for (size_t i = 0; i < log_.size(); i++) {
    if (visited[i] || !explains(log_[i], events_[event])) continue;
    visited[i] = true;
    if (log_[i].event < 0 || assign(log_[i].event, visited)) {
      log_[i].event = event;
      events_[event].injection = int(i);
      return true;
    }
  }
  return false;
}

// each pattern explains one line, so a new event may move earlier events to other patterns
bool Faults::bind_poison(int slice, int port, uint64_t line, uint64_t t_to) {
  PoisonEvent event;
  event.slice = slice;
  event.port = port;
  event.time = t_to;
  event.line = line;
  events_.push_back(event);
  std::vector<bool> visited(log_.size(), false);
  if (assign(int(events_.size() - 1), visited)) {
    debug("poison of line %llx explained by pattern %d", (unsigned long long)line, events_.back().injection);
    return true;
  }
  events_.pop_back();
  return false;
}

bool Faults::tag_lost(int slice, int set, uint64_t t_to) const {
  for (const Injection& injection : log_) {
    if (injection.kind != kFaultTag || injection.bits < 2 || injection.t_start > t_to) continue;
    if (injection.slice >= 0 && injection.slice != slice) continue;
    if (injection.set >= 0 && injection.set != set) continue;
    return true;
  }
  return false;
}

bool Faults::any_uncorrectable(int slice) const {
  for (const Injection& injection : log_) {
    if (injection.slice >= 0 && slice >= 0 && injection.slice != slice) continue;
    if (injection.kind == kFaultBuffer) return true;
    if (injection.kind == kFaultData && injection.bits >= 3) return true;
    if (injection.kind == kFaultTag && injection.bits >= 2) return true;
  }
  return false;
}

uint64_t Faults::count_slice(int kind, int bits, int slice) const {
  uint64_t total = 0;
  for (const Injection& injection : log_) {
    if (injection.kind == kind && injection.bits == bits && injection.slice == slice) total++;
  }
  return total;
}

uint64_t Faults::live(int kind, int bits) const {
  uint64_t total = 0;
  for (const Injection& injection : log_) total += injection.kind == kind && injection.bits == bits && injection.t_end == ~0ull;
  return total;
}

// live patterns counted once per slice and row address, so two words of one line count once
uint64_t Faults::live_words(int kind, int bits) const {
  std::set<uint64_t> rows;
  for (const Injection& injection : log_) {
    if (injection.kind != kind || injection.bits != bits || injection.t_end != ~0ull) continue;
    rows.insert((uint64_t(injection.slice + 1) << 32) | injection.addr);
  }
  return rows.size();
}

int Faults::rams_of_kind(unsigned kind) const {
  int total = 0;
  for (const RamInfo& ram : rams_) total += ram.kind == kind;
  return total;
}

void Faults::print_rams() const {
  for (size_t i = 0; i < rams_.size(); i++) {
    const RamInfo& ram = rams_[i];
    note("ram %zu kind %u depth %u width %u slice %d port %d bank %d word %d writes %llu %s", i, ram.kind, ram.depth,
         ram.width, ram.slice, ram.port, ram.bank, ram.word, (unsigned long long)ram.writes, ram.path.c_str());
  }
}

}  // namespace tb

extern "C" unsigned dorl_ram_register(const char* path, unsigned kind, unsigned depth,
                                      unsigned width) {
  return tb::Faults::get().register_ram(path, kind, depth, width);
}

extern "C" unsigned dorl_ram_write_hook(unsigned id, unsigned addr, unsigned* pos0, unsigned* pos1,
                                        unsigned* pos2) {
  unsigned positions[3] = {0, 0, 0};
  const unsigned bits = tb::Faults::get().write_hook(id, addr, positions);
  *pos0 = positions[0];
  *pos1 = positions[1];
  *pos2 = positions[2];
  return bits;
}
