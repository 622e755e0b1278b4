#pragma once

#include "env.h"

namespace tb {

// the AXI4 subordinate behind every slice manager port
class MemModel {
 public:
  explicit MemModel(Env& env);
  ~MemModel();
  void reset();
  void drive();
  void sample();
  void process();
  bool busy() const;

  int latency = 58;
  bool reorder = false;
  double err_read = 0;
  double err_write = 0;
  double poison_rate = 0;
  double bp = 0;
  // error response of a failed read or write, or 0 for SLVERR and DECERR at random
  int error_resp = 0;
  // responses for the next read of a line (one per beat) and the next write of a line, in place of the random ones
  std::unordered_map<uint64_t, std::array<int, 2>> read_resp_of_line;
  std::unordered_map<uint64_t, int> write_resp_of_line;

  uint64_t reads_by_part[kParts] = {};
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t read_bytes = 0;
  uint64_t read_errors = 0;
  uint64_t write_errors = 0;
  uint64_t poisoned = 0;
  uint64_t poison_writes = 0;
  std::unordered_map<uint64_t, int> reads_of_line;
  std::unordered_map<uint64_t, int> writes_of_line;
  std::unordered_map<uint64_t, int> awuser_of_line;
  // memory writes whose AWUSER the model knew exactly, and those it could narrow only to a set
  uint64_t owner_exact = 0;
  uint64_t owner_set = 0;
  // cycles from the AW handshake to the B handshake of the latest answered write of a line
  std::unordered_map<uint64_t, uint64_t> write_cycles_of_line;

 private:
  struct ReadJob {
    int id = 0;
    uint64_t line = 0;
    LineData data{};
    bool poison = false;
    int resp[2] = {0, 0};
    uint64_t ready = 0;
    int beat = 0;
  };
  struct WriteJob {
    int id = 0;
    uint64_t line = 0;
    int part = 0;
    uint64_t t_aw = 0;
    int beats = 0;
    LineData data{};
    uint64_t mask = 0;
    bool user[2] = {false, false};
  };
  struct WriteBeat {
    uint8_t data[32];
    uint32_t strobe = 0;
    bool last = false;
    bool user = false;
  };
  struct BJob {
    int id = 0;
    int resp = 0;
    uint64_t ready = 0;
    uint64_t line = 0;
    uint64_t t_aw = 0;
  };
  struct SliceState {
    bool ar_ready = false;
    bool aw_ready = false;
    bool w_ready = false;
    std::vector<ReadJob> reads;
    int r_job = -1;
    std::deque<WriteJob> aws;
    std::deque<WriteBeat> beats;
    std::vector<BJob> bs;
    int b_job = -1;
    uint64_t read_ids = 0;
    uint64_t write_ids = 0;
    std::unordered_map<uint64_t, int> write_lines;
    bool ar_fire = false;
    bool aw_fire = false;
    bool w_fire = false;
    bool r_fire = false;
    bool b_fire = false;
    int ar_id = 0;
    uint64_t ar_addr = 0;
    int ar_user = 0;
    int aw_id = 0;
    uint64_t aw_addr = 0;
    int aw_user = 0;
    WriteBeat w_beat;
  };

  void accept_ar(int slice);
  void accept_aw(int slice);
  void accept_w(int slice);
  void accept_beat(int slice, const WriteBeat& beat);
  void finish_write(int slice, WriteJob& job);
  void pick_r(int slice);
  void pick_b(int slice);

  Env& env_;
  Rng rng_;
  SliceState s_[kSlices];
};

}  // namespace tb
