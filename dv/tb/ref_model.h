#pragma once

#include "fault_hooks.h"
#include "tb_common.h"

namespace tb {

// memory contents behind the cache, with a short history per line
struct MemVersion {
  uint64_t time = 0;
  LineData data{};
  bool poison = false;
};

struct MemError {
  uint64_t time = 0;
  bool write = false;
  int resp = 0;
};

class MemImage {
 public:
  MemVersion current(uint64_t line) const;
  void write(uint64_t line, const uint8_t* data, uint64_t mask, bool poison);
  void set_poison(uint64_t line);
  void versions_between(uint64_t line, uint64_t t_from, uint64_t t_to,
                        std::vector<MemVersion>& out) const;
  void log_error(uint64_t line, bool write, int resp);
  // worst memory status seen for the line in the window, 0 if none
  int error_between(uint64_t line, uint64_t t_from, uint64_t t_to, bool* write_error = nullptr) const;

 private:
  std::unordered_map<uint64_t, std::vector<MemVersion>> lines_;
  std::unordered_map<uint64_t, std::vector<MemError>> errors_;
};

// one line value, or part of one, that a read may return
struct Version {
  LineData data{};
  uint64_t mask = 0;
  bool pdef = false;
  bool poison = false;
  bool mem = false;
  uint64_t t_issue = 0;
  uint64_t t_done = 0;
  int cls = -1;
  uint64_t seq = 0;
};

struct WriteInfo {
  uint64_t mask = kAllBytes;
  const uint8_t* data = nullptr;
  bool poison = false;
  bool mem_value = false;
  bool stash = false;
  int tgt = 0;
  int part = 0;
  int cls = -1;
  uint64_t seq = 0;
};

enum class ReadCheck { Ok, BadData, BadPoison, MissingPoison };

// correctable-error location table of one slice
struct CeEntry {
  bool valid = false;
  bool retired = false;
  int set = 0;
  int way = 0;
  int count = 0;
  uint64_t order = 0;
};

class CeTable {
 public:
  static constexpr int kEntries = 8;
  static constexpr int kCountMax = 255;

  // one corrected word at a location, true when the location retires with it
  bool record(int set, int way, int threshold);
  // set-and-way clean-invalidate or invalidate of the location, retired or not
  void release(int set, int way);
  int find(int set, int way) const;
  uint32_t entry_reg(int index) const;
  uint32_t info_reg() const;
  // SregRetireCount once every retirement step issued so far has finished
  uint32_t retire_count() const { return retirements_; }

 private:
  std::array<CeEntry, kEntries> entries_{};
  bool overflow_ = false;
  uint64_t next_order_ = 0;
  uint32_t retirements_ = 0;
};

// poison marker table of one slice, for cases that know which memory writes fail and which removals release
class MarkerTable {
 public:
  // a failed memory write of the line, false when it finds the table full and sets the overflow state
  bool fail(uint64_t line);
  void release(uint64_t line);
  void release_range(uint64_t first, uint64_t last);
  // software writes 1 to the overflow bit
  void clear_overflow() { overflow_ = false; }
  bool marked(uint64_t line) const;
  bool overflow() const { return overflow_; }
  // a read miss of the line returns poison
  bool poisons(uint64_t line) const { return overflow_ || marked(line); }
  uint32_t count_reg() const;
  // failures counted in SregDataUeCount, and the first failed line, which the UE address registers hold
  uint32_t failures() const { return failures_; }
  bool first_failed(uint64_t& line) const;

 private:
  std::vector<uint64_t> lines_;
  bool overflow_ = false;
  uint32_t failures_ = 0;
  bool logged_ = false;
  uint64_t first_ = 0;
};

class RefModel {
 public:
  explicit RefModel(MemImage& mem) : mem_(mem) {}

  uint64_t read_begin(uint64_t line, int cls, uint64_t seq);
  ReadCheck read_end(uint64_t id, const uint8_t* data, uint64_t need, bool poison, std::string& why);
  void read_drop(uint64_t id);

  uint64_t write_begin(uint64_t line, const WriteInfo& info);
  // a failed write may or may not have taken effect
  void write_end(uint64_t id, bool uncertain);
  void write_fail(uint64_t id);
  void write_drop(uint64_t id);
  bool write_notified(uint64_t id) const;

  bool stash_notice(uint64_t line, int tgt, int part);
  void maybe_poison(uint64_t line);
  void fill_error(uint64_t line, uint64_t window);
  // a write-back or no-allocate write answered with an error
  void write_failed(uint64_t line);
  // software ends the overflow state of a slice
  void clear_overflow(int slice) { overflow_[slice] = false; }
  void maybe_memory(uint64_t line, uint64_t t_from);
  bool poison_possible(uint64_t line, uint64_t t_to, int port = -1);
  bool poison_seen(uint64_t line);

  // a read, write or stash of the line by a partition, any of which may allocate it
  void note_owner(uint64_t line, int part);
  // a memory read of the line, so the line was missing when a request of the partition was admitted
  void fill_issued(uint64_t line, int part);
  // partitions that a memory write of the line may carry, and whether that partition is known exactly
  uint64_t owner_candidates(uint64_t line, bool& exact) const;
  // a memory write of the line was issued
  void owner_written(uint64_t line);
  static std::string parts_text(uint64_t mask);

  // generation that the next grant to a ring source from a slice must carry, flipped by each call
  int grant_generation(int port, int src, int slice);

  // reservations of a ring source at a slice, queued per generation in the order their grants arrived
  enum class Take { None, Maybe, Sure };
  void grant_arrived(int port, int src, int slice, int generation);
  // a flit without allow_retry and with good header parity takes or releases the oldest live reservation of its
  // generation, which is certain only while it is younger than RegRsvTimeout - 64 cycles
  Take take_reservation(int port, int src, int slice, int generation, uint64_t timeout);
  // a flit judged to find none was admitted, which only a grant still on its way when it was sent explains
  bool claim_reservation(int port, int src, int slice, int generation, uint64_t t_sent);

  // a maintenance sweep or set-and-way operation, which is not a line request
  // exact: lines it removes for certain, maybe: lines that it may remove, nothing else changes
  uint64_t maint_begin(Op op, const std::vector<uint64_t>& exact, const std::vector<uint64_t>& maybe);
  void maint_end(uint64_t id);
  void lines_in_set(int slice, int set, std::vector<uint64_t>& out) const;

  void reset();
  size_t reads_open() const { return reads_.size(); }
  size_t reads_deferred() const { return deferred_.size(); }
  // reads judged after an older write of their port was answered, those with such a write not performed, and
  // those among them whose data would have failed had the write been performed
  uint64_t deferred_judged() const { return deferred_judged_; }
  uint64_t deferred_retried() const { return deferred_retried_; }
  uint64_t deferred_old_value() const { return deferred_old_value_; }
  size_t writes_open() const;
  uint64_t checked_reads() const { return checked_reads_; }
  // expected value when the line has exactly one candidate, for directed tests
  bool settled_value(uint64_t line, LineData& data, bool& poison);
  void touched(std::vector<uint64_t>& out) const;

 private:
  struct WriteRec {
    uint64_t line = 0;
    Version value;
    bool done = false;
    bool folded = false;
    bool transient = false;
    bool stash = false;
    bool notified = false;
    int tgt = 0;
    int part = 0;
  };
  struct ReadRec {
    uint64_t line = 0;
    uint64_t t_issue = 0;
    int cls = -1;
    uint64_t seq = 0;
    std::vector<Version> snapshot;
    std::vector<uint64_t> prior;
  };
  struct LineState {
    std::vector<Version> settled;
    std::vector<uint64_t> writes;
    std::multiset<uint64_t> read_issues;
    bool ever_poison = false;
    bool write_failed = false;
  };

  struct DeferredRead {
    ReadRec rec;
    std::vector<Version> base;
    std::vector<Version> racing;
    std::vector<uint64_t> open;
    std::vector<Version> taken;
    std::vector<Version> maybe;
    std::vector<Version> skipped;
    LineData data{};
    uint64_t need = 0;
    bool poison = false;
    uint64_t t_end = 0;
  };

  LineState& state(uint64_t line);
  ReadCheck judge_read(uint64_t line, int cls, const std::vector<Version>& candidates, uint64_t t_end,
                       const uint8_t* data, uint64_t need, bool poison, std::string& why);
  void defer_read(ReadRec rec, std::vector<Version> base, std::vector<Version> racing, std::vector<uint64_t> open,
                  const uint8_t* data, uint64_t need, bool poison);
  void settle_write(uint64_t write_id, bool performed, bool uncertain);
  ReadCheck judge_deferred(const DeferredRead& deferred, const std::vector<Version>& also_performed,
                           std::string& why);
  void settle_at_reset();
  static void fold(std::vector<Version>& settled, const Version& value, bool optional);
  void complete(WriteRec& rec, bool optional);
  void prune(uint64_t line);

  struct PendingNotice {
    uint64_t line;
    int tgt;
    int part;
    uint64_t time;
  };

  struct MaintRec {
    Op op = Op::Clean;
    uint64_t t_begin = 0;
    std::vector<uint64_t> writes;
    std::vector<uint64_t> maybe;
  };

  enum class ClaimKind { Read, Partial, Full };
  struct Claim {
    uint64_t line = 0;
    int part = 0;
    uint64_t t_issue = 0;
    ClaimKind kind = ClaimKind::Read;
  };
  // requests that may have allocated the cached copy, from the latest memory read of the line on
  struct OwnerState {
    std::vector<uint64_t> open;
    std::map<int, uint64_t> closed;
    int dirty_owner = -1;
    int removals_open = 0;
    uint64_t writes = 0;
    // the first request of the line since reset, while no other request or memory write may precede it
    uint64_t first_claim = 0;
    uint64_t first_writes = 0;
    uint64_t first_done = ~0ull;
  };
  struct PendingLink {
    uint64_t id = 0;
    uint64_t line = 0;
    uint64_t time = ~0ull;
  };

  void link_claim(uint64_t request, uint64_t line, ClaimKind kind);
  void close_claim(uint64_t request, bool performed);
  void removal_begin(uint64_t line);
  void removal_end(uint64_t line);

  MemImage& mem_;
  std::unordered_map<uint64_t, MaintRec> maints_;
  std::unordered_map<uint64_t, LineState> lines_;
  std::deque<PendingNotice> pending_notices_;
  bool overflow_[kSlices] = {};
  uint32_t write_failures_[kSlices] = {};
  std::unordered_map<uint64_t, OwnerState> owners_;
  std::unordered_map<uint64_t, Claim> claims_;
  std::unordered_map<uint64_t, uint64_t> claim_of_request_;
  PendingLink unlinked_claim_;
  PendingLink unlinked_request_;
  ClaimKind unlinked_kind_ = ClaimKind::Read;
  std::unordered_map<uint64_t, WriteRec> writes_;
  std::unordered_map<uint64_t, ReadRec> reads_;
  std::unordered_map<uint64_t, DeferredRead> deferred_;
  std::unordered_multimap<uint64_t, uint64_t> deferred_by_write_;
  uint64_t deferred_judged_ = 0;
  uint64_t deferred_retried_ = 0;
  uint64_t deferred_old_value_ = 0;
  uint64_t next_id_ = 1;
  uint64_t checked_reads_ = 0;
  uint8_t grant_generations_[kPorts][kSrcPerPort][kSlices] = {};

  // uncertain once a reservation that may have expired was taken, as the block may have taken the next one, and
  // certain again when none is left
  struct Reservations {
    std::deque<uint64_t> arrivals;
    bool uncertain = false;
  };
  Reservations reservations_[kPorts][kSrcPerPort][kSlices][2];
};

}  // namespace tb
