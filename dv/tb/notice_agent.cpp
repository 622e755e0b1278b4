#include "notice_agent.h"

namespace tb {

void NoticeAgent::reset() {
  ready_ = false;
  fire_ = false;
  held_ = false;
}

void NoticeAgent::drive() {
  ready_ = !env_.in_reset && !stall && !env_.bp_rng.chance(bp);
  env_.top->notice_ready_i = ready_;
}

void NoticeAgent::sample() {
  Vdorl_top* top = env_.top;
  fire_ = false;
  const bool valid = top->notice_valid_o;
  if (env_.in_reset) {
    if (valid && env_.reset_checks) fail("notice_valid_o during reset");
    held_ = false;
    return;
  }
  const uint64_t addr = top->notice_addr_o;
  const int tgt = top->notice_tgt_o;
  const int part = top->notice_part_o;
  if (held_) {
    if (!valid) {
      fail("notice withdrawn before it was taken");
    } else if (addr != addr_ || tgt != tgt_ || part != part_) {
      fail("notice payload changed while held (%llx %d %d to %llx %d %d)", (unsigned long long)addr_, tgt_, part_,
           (unsigned long long)addr, tgt, part);
    }
  }
  held_ = valid && !ready_;
  addr_ = addr;
  tgt_ = tgt;
  part_ = part;
  fire_ = valid && ready_;
}

void NoticeAgent::process() {
  if (!fire_) return;
  received++;
  by_target[tgt_ & 15]++;
  env_.notices_received++;
  env_.progress();
  if (addr_ & 63) fail("notice address %llx is not line-aligned", (unsigned long long)addr_);
  const uint64_t line = addr_ >> 6;
  if (!env_.model.stash_notice(line, tgt_, part_)) {
    fail("notice for line %llx target %d partition %d matches no stash that may complete", (unsigned long long)line,
         tgt_, part_);
  }
  debug("notice line %llx target %d partition %d", (unsigned long long)line, tgt_, part_);
}

}  // namespace tb
