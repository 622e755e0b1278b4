#pragma once

#include "env.h"

namespace tb {

class ApbDriver {
 public:
  explicit ApbDriver(Env& env) : env_(env) {}
  void reset();
  void drive();
  void sample();
  void process();
  void push(bool write, uint16_t addr, uint32_t data, std::function<void(uint32_t, bool)> done);
  bool idle() const { return queue_.empty() && phase_ == 0; }
  uint64_t accesses() const { return accesses_; }
  int longest_waits() const { return longest_; }

 private:
  struct Access {
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    std::function<void(uint32_t, bool)> done;
  };

  Env& env_;
  std::deque<Access> queue_;
  int phase_ = 0;
  int waits_ = 0;
  int longest_ = 0;
  uint64_t accesses_ = 0;
  uint64_t t_start_ = 0;
  bool fire_ = false;
  uint32_t rdata_ = 0;
  bool slverr_ = false;
};

}  // namespace tb
