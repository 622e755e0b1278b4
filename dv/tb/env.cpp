#include "env.h"

#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"

namespace tb {

namespace {
constexpr uint64_t kApbLimit = 400;
constexpr uint64_t kInitSlack = 64;
constexpr uint64_t kSettle = 300;
}  // namespace

uint64_t AddrPool::fresh() { return fresh_next++; }

uint64_t AddrPool::pick(Rng& rng) {
  if (lines.empty() || rng.chance(fresh_share)) return fresh();
  return lines[rng.below(uint32_t(lines.size()))];
}

void AddrPool::add_spread(Rng& rng, int count, uint64_t base, uint64_t span, unsigned slice_mask) {
  std::set<uint64_t> seen(lines.begin(), lines.end());
  int added = 0;
  while (added < count) {
    const uint64_t line = base + rng.next() % span;
    if (!((slice_mask >> slice_of(line)) & 1) || seen.count(line)) continue;
    seen.insert(line);
    lines.push_back(line);
    added++;
  }
}

void AddrPool::add_conflict(Rng& rng, int sets, int per_set, uint64_t tag_base) {
  for (int k = 0; k < sets; k++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    for (int j = 0; j < per_set; j++) lines.push_back(line_addr_of(slice, set, tag_base + uint64_t(j) * 0x11 + uint64_t(k)));
  }
}

Env::Env(const Options& options, VerilatedContext* context)
    : opt(options), ctx(context), model(mem), rng(options.seed), bp_rng(options.seed ^ 0xB0B0B0ull) {
  top = new Vdorl_top(ctx);
  memory = std::make_unique<MemModel>(*this);
  memory->latency = opt.mem_lat;
  memory->reorder = opt.mem_reorder;
  memory->err_read = opt.mem_err_read;
  memory->err_write = opt.mem_err_write;
  memory->poison_rate = opt.mem_poison;
  memory->bp = opt.bp;
  apb = std::make_unique<ApbDriver>(*this);
  notices = std::make_unique<NoticeAgent>(*this);
  notices->bp = opt.bp;
  for (int port = 0; port < kPorts; port++) ports.push_back(make_port(*this, port));
  Faults::get().set_random(opt.inject_kind, opt.inject_bits, opt.inject_rate, opt.seed);
  // power-on starts released so that the first reset cycle is a falling edge of rst_ni, and the outputs are
  // checked from the first clock edge on because the state before it is arbitrary
  top->clk_i = 0;
  top->rst_ni = 1;
  top->eval();
  reset_checks = false;
}

Env::~Env() {
  top->final();
  delete top;
}

size_t Env::pending() const {
  size_t total = 0;
  for (const auto& port : ports) total += port->pending();
  return total;
}

void Env::traffic_off() {
  for (Traffic& traffic : traffic) traffic.enabled = false;
}

void Env::note_accept() {
  if (!t_first_accept) t_first_accept = g_now;
}

void Env::step() {
  g_now++;
  top->rst_ni = !in_reset;
  for (auto& port : ports) port->generate();
  for (auto& port : ports) port->drive();
  memory->drive();
  apb->drive();
  notices->drive();
  ctx->time(2 * g_now);
  top->clk_i = 0;
  top->eval();

  for (auto& port : ports) port->sample();
  memory->sample();
  apb->sample();
  notices->sample();
  ctx->time(2 * g_now + 1);
  top->clk_i = 1;
  top->eval();

  // issues before responses, so a response in the same cycle never hides a value from a new read
  reset_checks = true;
  for (auto& port : ports) port->issue_phase();
  memory->process();
  for (auto& port : ports) port->response_phase();
  notices->process();
  apb->process();

  if (uint64_t(ctx->errorCount()) > sva_errors) {
    sva_errors = uint64_t(ctx->errorCount());
    fail("design assertion failed (message above)");
  }
  if (!in_reset && pending() > 0 && g_now - last_progress > opt.watchdog) {
    fail("hang: no response for %llu cycles with %zu requests outstanding", (unsigned long long)opt.watchdog, pending());
    for (const auto& port : ports) port->report();
    g_stop = true;
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !g_stop; i++) step();
}

void Env::wait(uint64_t cycles) { run(cycles); }

bool Env::wait_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) return true;
    if (g_stop) return false;
    step();
  }
  return done();
}

void Env::reset_block(int cycles) {
  in_reset = true;
  init_done = false;
  resets++;
  for (auto& port : ports) port->reset();
  memory->reset();
  apb->reset();
  notices->reset();
  model.reset();
  inflight_parts.clear();
  Faults::get().reset();
  link_errors_expected = 0;
  timeouts_expected = 0;
  for (uint64_t& count : timeouts_by_slice) count = 0;
  settle_until = 0;
  last_grant = 0;
  stash_completed = 0;
  notices_received = 0;
  counters_exact = true;
  part_count = kParts;
  trk_limit = 32;
  rsv_timeout = 1024;
  for (int i = 0; i < cycles; i++) step();
  in_reset = false;
  t_release = g_now;
  t_first_accept = 0;
  t_init_zero = 0;
  t_last_reset = g_now;
  last_progress = g_now;
}

void Env::wait_init() {
  bool done = false;
  const uint64_t limit = t_release + kInitCycles + kApbLimit + kInitSlack;
  while (!done && g_now < limit && !g_stop) {
    const uint32_t status = apb_read(kRegInitStatus);
    if (status & 1) {
      done = true;
      t_init_seen = g_now;
      const uint32_t slices = (status >> 8) & 0xFF;
      const uint32_t expected = (1u << kSlices) - 1;
      if (slices != expected) fail("RegInitStatus %08x: slice bits %02x, expected %02x", status, slices, expected);
    } else {
      t_init_zero = g_now;
    }
  }
  if (!done) {
    fail("initialization not finished %llu cycles after reset", (unsigned long long)(g_now - t_release));
    g_stop = true;
    return;
  }
  if (t_init_seen - t_release > uint64_t(kInitCycles) + kInitSlack) {
    fail("initialization took %llu cycles, more than 2 x NumSets", (unsigned long long)(t_init_seen - t_release));
  }
  if (t_first_accept && t_init_zero && t_first_accept + 2 < t_init_zero) {
    fail("a port accepted at cycle %llu while RegInitStatus still read 0 at %llu", (unsigned long long)t_first_accept,
         (unsigned long long)t_init_zero);
  }
  init_done = true;
  progress();
}

bool Env::drain(uint64_t limit) {
  traffic_off();
  const bool idle = wait_until([&] { return pending() == 0 && apb->idle(); }, limit);
  if (!idle) {
    fail("requests still outstanding after %llu drain cycles", (unsigned long long)limit);
    return false;
  }
  wait_until([&] { return !memory->busy(); }, limit);
  run(kSettle);
  return true;
}

uint32_t Env::apb_read(uint16_t addr, bool* error) {
  bool done = false;
  uint32_t value = 0;
  bool slverr = false;
  apb->push(false, addr, 0, [&](uint32_t data, bool err) {
    done = true;
    value = data;
    slverr = err;
  });
  if (!wait_until([&] { return done; }, kApbLimit)) {
    fail("APB read of %04x did not complete", addr);
    g_stop = true;
  }
  if (error) {
    *error = slverr;
  } else if (slverr) {
    fail("APB read of %04x answered with pslverr", addr);
  }
  return value;
}

bool Env::apb_write(uint16_t addr, uint32_t value) {
  bool done = false;
  bool slverr = false;
  apb->push(true, addr, value, [&](uint32_t, bool err) {
    done = true;
    slverr = err;
  });
  if (!wait_until([&] { return done; }, kApbLimit)) {
    fail("APB write of %04x did not complete", addr);
    g_stop = true;
  }
  return !slverr;
}

uint64_t Env::slice_sum(uint16_t offset) {
  uint64_t total = 0;
  for (int slice = 0; slice < kSlices; slice++) total += slice_reg(slice, offset);
  return total;
}

void Env::set_partitions(int count) {
  if (!apb_write(kRegPartCount, uint32_t(count))) fail("RegPartCount write of %d refused", count);
  part_count = count;
}

void Env::set_mask(int part, uint32_t mask) {
  if (!apb_write(uint16_t(kRegWayMaskBase + 4 * part), mask)) fail("RegWayMask[%d] write refused", part);
}

void Env::set_limit(int part, uint32_t limit) {
  if (!apb_write(uint16_t(kRegCapLimitBase + 4 * part), limit)) fail("RegCapLimit[%d] write refused", part);
}

void Env::offer(int port, const Req& req, std::function<void(const Done&)> callback) {
  ports[port]->push(req, std::move(callback));
}

Done Env::request(int port, const Req& req, uint64_t limit) {
  Done result;
  bool done = false;
  ports[port]->push(req, [&](const Done& response) {
    result = response;
    done = true;
  });
  if (!wait_until([&] { return done; }, limit)) {
    fail("port %d %s of line %012llx got no response in %llu cycles", port, op_name(req.op),
         (unsigned long long)req.line, (unsigned long long)limit);
    g_stop = true;
  }
  return result;
}

void Env::count_good(uint64_t line, int bytes) { good_bytes[slice_of(line)] += uint64_t(bytes); }

void Env::part_end(uint64_t line, int part) {
  auto found = inflight_parts.find(line);
  if (found == inflight_parts.end()) return;
  auto entry = found->second.find(part);
  if (entry != found->second.end()) found->second.erase(entry);
  if (found->second.empty()) inflight_parts.erase(found);
}

bool Env::part_inflight(uint64_t line, int part) const {
  auto found = inflight_parts.find(line);
  return found != inflight_parts.end() && found->second.count(part);
}

void Env::end_of_run_checks() {
  for (auto& port : ports) port->final_checks();
  if (model.reads_open()) fail("model still holds %zu reads without a response", model.reads_open());
  if (model.reads_deferred()) {
    fail("model still holds %zu reads whose older write of the same port was never answered", model.reads_deferred());
  }
  if (g_stop) return;

  // a lost reservation may be taken by a later resend of its source, so every reservation granted up to the
  // last lost resend must have timed out before the counters are read
  if (timeouts_expected) settle_until = std::max(settle_until, last_grant + rsv_timeout + 200);
  while (g_now < settle_until && !g_stop) step();

  const Faults& faults = Faults::get();
  const uint64_t data_ce = slice_sum(kSregDataCeCount);
  const uint64_t data_ue = slice_sum(kSregDataUeCount);
  const uint64_t tag_ce = slice_sum(kSregTagCeCount);
  const uint64_t tag_ue = slice_sum(kSregTagUeCount);
  const uint64_t stash_drops = slice_sum(kSregStashDrop);
  const uint64_t notice_drops = slice_sum(kSregNoticeDrop);
  const uint64_t timeouts = slice_sum(kSregRsvTimeoutCount);
  const uint32_t link_count = apb_read(kRegLinkErrCount);
  const uint32_t irq_status = apb_read(kRegIrqStatus);
  note("counters: data ce %llu ue %llu, tag ce %llu ue %llu, stash drops %llu, notice drops %llu, timeouts %llu, "
       "link errors %u, irq status %x",
       (unsigned long long)data_ce, (unsigned long long)data_ue, (unsigned long long)tag_ce,
       (unsigned long long)tag_ue, (unsigned long long)stash_drops, (unsigned long long)notice_drops,
       (unsigned long long)timeouts, link_count, irq_status);

  const bool data_faults = faults.count(kFaultData, 1) + faults.count(kFaultData, 2) + faults.count(kFaultData, 3) > 0;
  const bool tag_faults = faults.count(kFaultTag, 1) + faults.count(kFaultTag, 2) > 0;
  const bool buffer_faults = faults.count(kFaultBuffer, 1) + faults.count(kFaultBuffer, 2) > 0;
  const bool write_errors = memory->write_errors > 0;
  if (!data_faults && !tag_faults && !buffer_faults) {
    if (data_ce || tag_ce || tag_ue) fail("error counters moved with no injected fault");
    if (data_ue && !write_errors) fail("SregDataUeCount is %llu with no fault and no failed write", (unsigned long long)data_ue);
  }
  if (((irq_status >> kIrqCe) & 1) != ((data_ce + tag_ce) > 0)) {
    fail("irq status CE %u with %llu corrected events", (irq_status >> kIrqCe) & 1, (unsigned long long)(data_ce + tag_ce));
  }
  if (((irq_status >> kIrqUe) & 1) != ((data_ue + tag_ue) > 0)) {
    fail("irq status UE %u with %llu uncorrectable events", (irq_status >> kIrqUe) & 1, (unsigned long long)(data_ue + tag_ue));
  }
  if (((irq_status >> kIrqLink) & 1) != (link_count > 0)) {
    fail("irq status link %u with %u link errors", (irq_status >> kIrqLink) & 1, link_count);
  }
  const uint32_t irq_enable = apb_read(kRegIrqEnable);
  run(3);
  const uint32_t lines = uint32_t(top->irq_ce_o) << kIrqCe | uint32_t(top->irq_ue_o) << kIrqUe |
                         uint32_t(top->irq_link_o) << kIrqLink | uint32_t(top->irq_maint_o) << kIrqMaint;
  if (lines != (irq_status & irq_enable & 0xF)) {
    fail("interrupt lines %x with status %x and enable %x", lines, irq_status, irq_enable);
  }
  if (counters_exact) {
    if (link_count != link_errors_expected) {
      fail("RegLinkErrCount is %u, expected %llu", link_count, (unsigned long long)link_errors_expected);
    }
    if (timeouts != timeouts_expected) {
      fail("reservation time-outs counted %llu, expected %llu", (unsigned long long)timeouts,
           (unsigned long long)timeouts_expected);
      for (int slice = 0; slice < kSlices; slice++) {
        const uint32_t counted = slice_reg(slice, kSregRsvTimeoutCount);
        if (counted != timeouts_by_slice[slice]) {
          note("  slice %d counted %u time-outs, expected %llu", slice, counted, (unsigned long long)timeouts_by_slice[slice]);
        }
      }
    }
    if (stash_completed != notices_received + stash_drops + notice_drops) {
      fail("%llu stashes completed but %llu notices received, %llu stashes dropped and %llu notices discarded",
           (unsigned long long)stash_completed, (unsigned long long)notices_received, (unsigned long long)stash_drops,
           (unsigned long long)notice_drops);
    }
  }
}

}  // namespace tb
