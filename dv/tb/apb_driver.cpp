#include "apb_driver.h"

namespace tb {

namespace {
constexpr int kMaxWaits = 8;
}  // namespace

void ApbDriver::reset() {
  queue_.clear();
  phase_ = 0;
  waits_ = 0;
  fire_ = false;
}

void ApbDriver::push(bool write, uint16_t addr, uint32_t data, std::function<void(uint32_t, bool)> done) {
  Access access;
  access.write = write;
  access.addr = addr;
  access.data = data;
  access.done = std::move(done);
  queue_.push_back(std::move(access));
}

void ApbDriver::drive() {
  Vdorl_top* top = env_.top;
  if (env_.in_reset) {
    phase_ = 0;
  } else if (phase_ == 0 && !queue_.empty()) {
    phase_ = 1;
  }
  top->apb_psel_i = phase_ != 0;
  top->apb_penable_i = phase_ == 2;
  if (phase_ != 0) {
    const Access& access = queue_.front();
    top->apb_pwrite_i = access.write;
    top->apb_paddr_i = access.addr;
    top->apb_pwdata_i = access.write ? access.data : 0;
  } else {
    top->apb_pwrite_i = 0;
  }
}

void ApbDriver::sample() {
  Vdorl_top* top = env_.top;
  fire_ = false;
  if (env_.in_reset) {
    if (top->apb_prdata_o != 0 && env_.reset_checks) fail("apb_prdata_o is %08x during reset", top->apb_prdata_o);
    return;
  }
  if (phase_ == 2 && top->apb_pready_o) {
    fire_ = true;
    rdata_ = top->apb_prdata_o;
    slverr_ = top->apb_pslverr_o;
  }
}

void ApbDriver::process() {
  if (env_.in_reset) return;
  if (phase_ == 1) {
    phase_ = 2;
    waits_ = 0;
    t_start_ = g_now;
    return;
  }
  if (phase_ != 2) return;
  if (!fire_) {
    if (++waits_ == kMaxWaits + 1) {
      const Access& access = queue_.front();
      fail("APB %s of %04x started at cycle %llu has no pready after %d wait states", access.write ? "write" : "read",
           access.addr, (unsigned long long)t_start_, kMaxWaits);
    }
    return;
  }
  accesses_++;
  longest_ = std::max(longest_, waits_);
  if (waits_ > kMaxWaits) {
    note("APB access to %04x completed after %d wait states", queue_.front().addr, waits_);
  }
  Access access = std::move(queue_.front());
  queue_.pop_front();
  phase_ = queue_.empty() ? 0 : 1;
  if (access.done) access.done(access.write ? 0 : rdata_, slverr_);
}

}  // namespace tb
