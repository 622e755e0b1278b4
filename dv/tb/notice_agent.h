#pragma once

#include "env.h"

namespace tb {

// the stash target agents behind the shared notice port
class NoticeAgent {
 public:
  explicit NoticeAgent(Env& env) : env_(env) {}
  void reset();
  void drive();
  void sample();
  void process();

  double bp = 0;
  bool stall = false;
  uint64_t received = 0;
  uint64_t by_target[16] = {};

 private:
  Env& env_;
  bool ready_ = false;
  bool fire_ = false;
  bool held_ = false;
  uint64_t addr_ = 0;
  int tgt_ = 0;
  int part_ = 0;
};

}  // namespace tb
