#pragma once

#ifdef DORL_VARIANT_AXI

#include "env.h"

namespace tb {

enum AxiBad {
  kAxiGood = 0,
  kAxiFixed,
  kAxiReservedBurst,
  kAxiWideSize,
  kAxiWrapAlign,
  kAxiWrapLength,
  kAxiCross4k,
  kAxiBadOp,
  kAxiOpOnRead,
  kAxiStashOnRead,
  kAxiStashMaint,
  kAxiBadPart,
  kAxiBadKinds
};

enum AxiOp { kAxOpNormal = 0, kAxOpClean = 1, kAxOpCleanInv = 2, kAxOpInv = 3 };

struct AxiBurst {
  bool write = false;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 5;
  int burst = 1;
  int op = kAxOpNormal;
  bool stash = false;
  int tgt = 0;
  int part = 0;
  int bad = kAxiGood;
  bool full = true;
  double poison = 0;
};

class AxiPort : public PortDriver {
 public:
  AxiPort(Env& env, int port);
  void reset() override;
  void drive() override;
  void sample() override;
  void issue_phase() override;
  void response_phase() override;
  size_t pending() const override;
  void push(const Req& req, std::function<void(const Done&)> callback) override;
  void generate() override;
  void final_checks() override;
  void report() const override;

  void push_burst(const AxiBurst& shape, std::function<void(const Done&)> callback = nullptr, uint64_t tag = 0);
  uint64_t refused = 0;
  uint64_t read_lines = 0;
  uint64_t write_lines = 0;
  uint64_t first_ar = 0;
  // chance per cycle that a W beat is held back, so a line is gathered over many cycles
  double w_hold = 0;

 private:
  struct Beat {
    uint64_t addr = 0;
    int lo = 0;
    int hi = 0;
    int line_index = 0;
  };
  struct LinePart {
    uint64_t line = 0;
    uint64_t need = 0;
    LineData data{};
    bool poison = false;
    int beats = 0;
    int seen = 0;
    int poison_seen = -1;
    LineData got{};
    uint64_t model_id = 0;
    bool stash = false;
    Op op = Op::Read;
  };
  struct Burst {
    AxiBurst shape;
    std::vector<Beat> beats;
    std::vector<LinePart> lines;
    std::vector<std::array<uint8_t, 32>> wdata;
    std::vector<uint32_t> wstrb;
    std::vector<bool> wuser;
    int next = 0;
    bool addr_done = false;
    bool data_done = false;
    uint64_t t_issue = 0;
    uint64_t t_first = 0;
    uint64_t seq = 0;
    uint64_t tag = 0;
    std::function<void(const Done&)> callback;
  };
  using BurstPtr = std::shared_ptr<Burst>;

  BurstPtr build(const AxiBurst& shape);
  void plan_beats(Burst& burst);
  void plan_write_data(Burst& burst);
  void on_ar(const BurstPtr& burst);
  void on_aw(const BurstPtr& burst);
  void on_r(int id, const uint8_t* data, int resp, bool last, bool user);
  void on_b(int id, int resp);
  void apply_bad(AxiBurst& shape, int bad);
  std::string describe(const Burst& burst) const;
  uint32_t user_bits(const AxiBurst& shape) const;

  Rng rng_;
  std::deque<BurstPtr> ar_queue_;
  std::deque<BurstPtr> aw_queue_;
  std::deque<BurstPtr> w_queue_;
  std::map<int, std::deque<BurstPtr>> reads_;
  std::map<int, std::deque<BurstPtr>> writes_;
  uint64_t ar_seq_ = 0;
  uint64_t aw_seq_ = 0;
  int open_line_id_ = -1;

  bool ar_valid_ = false;
  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool r_ready_ = false;
  bool b_ready_ = false;
  bool ar_fire_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool r_fire_ = false;
  bool b_fire_ = false;
  int r_id_ = 0;
  int r_resp_ = 0;
  bool r_last_ = false;
  bool r_user_ = false;
  uint8_t r_data_[32] = {};
  int b_id_ = 0;
  int b_resp_ = 0;
};

}  // namespace tb

#endif
