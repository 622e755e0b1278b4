#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vdorl_ecc_tb.h"
#include "verilated.h"

namespace {

constexpr int kCodeBits = 275;
constexpr int kWordBits = 256;
constexpr int kCorLatency = 4;
constexpr int kSynDelay = 2;
constexpr int kOutDelay = kSynDelay + kCorLatency;

struct BchVector {
  std::string group;
  std::string data;
  std::string error;
  std::string code;
  std::string expect;
  int status;
  uint32_t syndrome;
};

struct TagVector {
  uint64_t data;
  uint64_t error;
  uint64_t check;
  uint64_t expect_data;
  uint64_t expect_check;
  int err;
  int ue;
};

struct InFlight {
  uint32_t index;
  uint64_t cycle;
};

// pass and fail per named check
class Results {
 public:
  void check(const std::string& name, bool ok) {
    auto& entry = table_[name];
    if (names_.count(name) == 0) {
      names_[name] = order_.size();
      order_.push_back(name);
    }
    entry.first += ok ? 1 : 0;
    entry.second += ok ? 0 : 1;
  }

  int report() const {
    int failed = 0;
    for (const auto& name : order_) {
      const auto& entry = table_.at(name);
      bool ok = entry.second == 0;
      failed += ok ? 0 : 1;
      std::printf("%s %s (%lu checked, %lu wrong)\n", ok ? "PASS" : "FAIL", name.c_str(),
                  entry.first + entry.second, entry.second);
    }
    return failed;
  }

 private:
  std::map<std::string, std::pair<unsigned long, unsigned long>> table_;
  std::map<std::string, size_t> names_;
  std::vector<std::string> order_;
};

int hex_digit(char c) {
  if (c >= '0' && c <= '9') return c - '0';
  if (c >= 'a' && c <= 'f') return c - 'a' + 10;
  if (c >= 'A' && c <= 'F') return c - 'A' + 10;
  std::fprintf(stderr, "bad hex digit '%c'\n", c);
  std::exit(2);
}

void set_wide(uint32_t* words, int bits, const std::string& hex) {
  int count = (bits + 31) / 32;
  for (int i = 0; i < count; ++i) words[i] = 0;
  int position = 0;
  for (auto it = hex.rbegin(); it != hex.rend(); ++it, position += 4) {
    uint32_t digit = hex_digit(*it);
    if (position < bits) words[position / 32] |= digit << (position % 32);
  }
}

std::string get_wide(const uint32_t* words, int bits) {
  int digits = (bits + 3) / 4;
  std::string hex(digits, '0');
  for (int d = 0; d < digits; ++d) {
    uint32_t value = (words[(4 * d) / 32] >> ((4 * d) % 32)) & 0xf;
    hex[digits - 1 - d] = "0123456789abcdef"[value];
  }
  return hex;
}

std::vector<std::string> split(const std::string& line) {
  std::istringstream stream(line);
  std::vector<std::string> fields;
  std::string field;
  while (stream >> field) fields.push_back(field);
  return fields;
}

class Bench {
 public:
  Bench(VerilatedContext* context, Results* results)
      : context_(context), results_(results), top_(new Vdorl_ecc_tb{context}) {}

  ~Bench() { top_->final(); }

  Vdorl_ecc_tb* top() { return top_.get(); }

  void load(const std::string& dir) {
    std::ifstream bch(dir + "/bch_vectors.txt");
    std::string line;
    if (!std::getline(bch, line)) fail_load("bch_vectors.txt");
    auto header = split(line);
    for (size_t i = 0; i + 1 < header.size(); i += 2) constants_[header[i]] = std::stoul(header[i + 1], nullptr, 16);
    while (std::getline(bch, line)) {
      auto f = split(line);
      if (f.size() != 7) fail_load("bch_vectors.txt");
      bch_.push_back({f[0], f[1], f[2], f[3], f[4], std::stoi(f[5]),
                      static_cast<uint32_t>(std::stoul(f[6], nullptr, 16))});
    }

    std::ifstream tag(dir + "/secded_vectors.txt");
    if (!std::getline(tag, line)) fail_load("secded_vectors.txt");
    header = split(line);
    tag_width_ = std::stoi(header.at(1));
    while (std::getline(tag, line)) {
      auto f = split(line);
      if (f.size() != 7) fail_load("secded_vectors.txt");
      tag_.push_back({std::stoull(f[0], nullptr, 16), std::stoull(f[1], nullptr, 16),
                      std::stoull(f[2], nullptr, 16), std::stoull(f[3], nullptr, 16),
                      std::stoull(f[4], nullptr, 16), std::stoi(f[5]), std::stoi(f[6])});
    }
    if (bch_.empty() || tag_.empty()) fail_load("vector files");
  }

  void check_constants() {
    top_->eval();
    results_->check("constants", top_->gf_poly_o == constants_["poly"]);
    results_->check("constants", static_cast<int>(top_->tag_entry_bits_o) == tag_width_);
  }

  // nothing may come out of the pipeline during or after a reset
  void reset(int cycles) {
    in_flight_.clear();
    syn_flight_.clear();
    top_->rst_ni = 0;
    top_->valid_i = 0;
    for (int i = 0; i < cycles; ++i) step(true);
    top_->rst_ni = 1;
  }

  // drive every code vector, with bubbles in the triple group and one reset in mid-traffic
  void run_bch(uint32_t seed) {
    std::mt19937 rng(seed);
    std::deque<uint32_t> todo;
    for (uint32_t i = 0; i < bch_.size(); ++i) todo.push_back(i);
    uint32_t reset_at = static_cast<uint32_t>(bch_.size() / 2);
    bool reset_done = false;

    while (!todo.empty()) {
      uint32_t index = todo.front();
      if (!reset_done && index >= reset_at && in_flight_.size() == kOutDelay - 1) {
        // words still in the pipeline are lost and go again after the reset
        std::vector<uint32_t> lost;
        for (const auto& f : in_flight_) lost.push_back(f.index);
        reset(3);
        for (auto it = lost.rbegin(); it != lost.rend(); ++it) todo.push_front(*it);
        reset_done = true;
        after_reset_ = true;
        continue;
      }
      bool bubble = bch_[index].group == "triple" && (rng() % 4) == 0;
      if (bubble) {
        top_->valid_i = 0;
        step(true);
        continue;
      }
      drive(index);
      todo.pop_front();
    }
    top_->valid_i = 0;
    for (int i = 0; i < kOutDelay + 2; ++i) step(true);
    results_->check("every word returned once", in_flight_.empty() && syn_flight_.empty());
    results_->check("reset in mid-traffic", reset_done);
    results_->check("word in first cycle after reset", first_after_reset_seen_);
    for (const auto& entry : returned_) {
      results_->check("every word returned once", entry.second == 1);
    }
    results_->check("every word returned once", returned_.size() == bch_.size());
  }

  void run_tag() {
    for (const auto& v : tag_) {
      top_->tag_data_i = v.data;
      top_->tag_error_i = v.error;
      top_->eval();
      bool enc_ok = top_->tag_check_o == v.check;
      bool dec_ok = top_->tag_data_o == v.expect_data && top_->tag_fixed_check_o == v.expect_check &&
                    top_->tag_err_o == v.err && top_->tag_ue_o == v.ue;
      results_->check("secded encode", enc_ok);
      int flips = __builtin_popcountll(v.error);
      const char* name = flips == 0 ? "secded clean" : flips == 1 ? "secded single" : "secded double";
      results_->check(name, dec_ok);
      if (!dec_ok && failures_++ < 10) {
        std::printf("secded mismatch data %llx error %llx: got %llx %x err %d ue %d\n",
                    static_cast<unsigned long long>(v.data), static_cast<unsigned long long>(v.error),
                    static_cast<unsigned long long>(top_->tag_data_o), top_->tag_fixed_check_o,
                    top_->tag_err_o, top_->tag_ue_o);
      }
    }
  }

  bool assertions_failed() const { return context_->gotError(); }

 private:
  [[noreturn]] void fail_load(const char* what) {
    std::fprintf(stderr, "cannot read %s\n", what);
    std::exit(2);
  }

  void drive(uint32_t index) {
    const auto& v = bch_[index];
    set_wide(top_->data_i.data(), kWordBits, v.data);
    set_wide(top_->error_i.data(), kCodeBits, v.error);
    top_->meta_i = index;
    top_->valid_i = 1;
    top_->eval();
    bool enc_ok = get_wide(top_->enc_code_o.data(), kCodeBits) == v.code;
    results_->check("encoder matches galois", enc_ok);
    step(true);
    if (after_reset_) {
      after_reset_ = false;
      first_after_reset_ = index;
    }
  }

  void step(bool watch) {
    top_->clk_i = 0;
    top_->eval();
    if (top_->valid_i && top_->rst_ni) {
      in_flight_.push_back({static_cast<uint32_t>(top_->meta_i), cycle_});
      syn_flight_.push_back({static_cast<uint32_t>(top_->meta_i), cycle_});
    }
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    if (watch) observe();
  }

  void observe() {
    if (top_->syn_valid_o) {
      bool ordered = !syn_flight_.empty() && syn_flight_.front().index == top_->syn_meta_o;
      results_->check("syndrome order and latency",
                      ordered && cycle_ - syn_flight_.front().cycle == kSynDelay);
      if (ordered) {
        const auto& v = bch_[syn_flight_.front().index];
        results_->check("syndrome matches galois", top_->syn_o == v.syndrome);
        results_->check("syndrome zero flag", top_->syn_zero_o == (v.syndrome == 0));
        syn_flight_.pop_front();
      }
    }
    if (top_->valid_o) {
      bool ordered = !in_flight_.empty() && in_flight_.front().index == top_->meta_o;
      results_->check("corrector order and latency",
                      ordered && cycle_ - in_flight_.front().cycle == kOutDelay);
      if (!ordered) return;
      uint32_t index = in_flight_.front().index;
      in_flight_.pop_front();
      returned_[index] += 1;
      const auto& v = bch_[index];
      std::string got = get_wide(top_->code_o.data(), kCodeBits);
      bool ok = got == v.expect && static_cast<int>(top_->status_o) == v.status;
      results_->check(v.group + " words", ok);
      if (index == first_after_reset_) {
        first_after_reset_seen_ = true;
        results_->check("word in first cycle after reset", ok);
      }
      if (!ok && failures_++ < 10) {
        std::printf("%s mismatch at vector %u error %s: status %d want %d\n  got  %s\n  want %s\n",
                    v.group.c_str(), index, v.error.c_str(), static_cast<int>(top_->status_o), v.status,
                    got.c_str(), v.expect.c_str());
      }
    }
  }

  VerilatedContext* context_;
  Results* results_;
  std::unique_ptr<Vdorl_ecc_tb> top_;
  std::map<std::string, unsigned long> constants_;
  std::vector<BchVector> bch_;
  std::vector<TagVector> tag_;
  int tag_width_ = 0;
  std::deque<InFlight> in_flight_;
  std::deque<InFlight> syn_flight_;
  std::map<uint32_t, int> returned_;
  uint64_t cycle_ = 0;
  bool after_reset_ = false;
  uint32_t first_after_reset_ = UINT32_MAX;
  bool first_after_reset_seen_ = false;
  int failures_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  std::string dir = "build/ecc/vectors";
  uint32_t seed = 1;
  for (int i = 1; i + 1 < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--vectors") dir = argv[++i];
    else if (arg == "--seed") seed = static_cast<uint32_t>(std::stoul(argv[++i]));
  }

  auto context = std::make_unique<VerilatedContext>();
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  Results results;
  Bench bench(context.get(), &results);
  bench.load(dir);
  bench.check_constants();
  bench.reset(4);
  bench.run_bch(seed);
  bench.run_tag();
  results.check("no assertion failed", !bench.assertions_failed());
  return results.report() == 0 ? 0 : 1;
}
