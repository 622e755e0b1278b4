#ifdef DORL_VARIANT_AXI

#include "axi_driver.h"

namespace tb {

namespace {

constexpr int kRespOkay = 0;
constexpr int kRespSlvErr = 2;
constexpr int kSubIdW = 6;
constexpr uint64_t kErrorWindow = 64;
constexpr uint64_t kPage = 4096;

bool zero32(const uint8_t* data) {
  for (int i = 0; i < 32; i++) {
    if (data[i]) return false;
  }
  return true;
}

Op line_op(int ax_op) {
  switch (ax_op) {
    case kAxOpClean: return Op::Clean;
    case kAxOpCleanInv: return Op::CleanInv;
    case kAxOpInv: return Op::Inv;
    default: return Op::Write;
  }
}

}  // namespace

AxiPort::AxiPort(Env& env, int port) : PortDriver(env, port), rng_(env.opt.seed * 977 + port) {}

void AxiPort::reset() {
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  reads_.clear();
  writes_.clear();
  open_line_id_ = -1;
  ar_valid_ = aw_valid_ = w_valid_ = r_ready_ = b_ready_ = false;
  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
}

size_t AxiPort::pending() const {
  size_t total = ar_queue_.size() + aw_queue_.size();
  for (const auto& entry : reads_) total += entry.second.size();
  for (const auto& entry : writes_) total += entry.second.size();
  return total;
}

uint32_t AxiPort::user_bits(const AxiBurst& shape) const {
  return (uint32_t(shape.op & 7) << 11) | (uint32_t(shape.tgt & 15) << 7) | (uint32_t(shape.stash) << 6) |
         uint32_t(shape.part & 63);
}

std::string AxiPort::describe(const Burst& burst) const {
  const AxiBurst& s = burst.shape;
  return strf("port %d %s id %d addr %012llx len %d size %d burst %d op %d stash %d part %d%s", port_,
              s.write ? "AW" : "AR", s.id, (unsigned long long)s.addr, s.len, s.size, s.burst, s.op, s.stash, s.part,
              s.bad ? strf(" bad %d", s.bad).c_str() : "");
}

// beat addresses and byte lanes as AXI4 defines them
void AxiPort::plan_beats(Burst& burst) {
  const AxiBurst& s = burst.shape;
  const uint64_t bytes = 1ull << s.size;
  const uint64_t aligned = s.addr & ~(bytes - 1);
  const uint64_t total = bytes * uint64_t(s.len + 1);
  const uint64_t lower = s.addr & ~(total - 1);
  std::map<uint64_t, int> index;
  for (int n = 0; n <= s.len; n++) {
    uint64_t addr;
    if (s.burst == 2) {
      addr = s.addr + uint64_t(n) * bytes;
      if (addr >= lower + total) addr -= total;
    } else {
      addr = n == 0 ? s.addr : aligned + uint64_t(n) * bytes;
    }
    Beat beat;
    beat.addr = addr;
    beat.lo = int(addr & 31);
    beat.hi = int(((addr & ~(bytes - 1)) + bytes - 1) & 31);
    const uint64_t line = addr >> 6;
    auto found = index.find(line);
    if (found == index.end()) {
      LinePart part;
      part.line = line;
      found = index.emplace(line, int(burst.lines.size())).first;
      burst.lines.push_back(part);
    }
    beat.line_index = found->second;
    LinePart& part = burst.lines[beat.line_index];
    part.beats++;
    for (int lane = beat.lo; lane <= beat.hi; lane++) part.need |= 1ull << ((addr & 32) + uint64_t(lane));
    burst.beats.push_back(beat);
  }
}

void AxiPort::plan_write_data(Burst& burst) {
  const AxiBurst& s = burst.shape;
  const int beats = s.len + 1;
  burst.wdata.resize(beats);
  burst.wstrb.resize(beats);
  burst.wuser.resize(beats);
  for (int n = 0; n < beats; n++) {
    for (uint8_t& byte : burst.wdata[n]) byte = uint8_t(rng_.next());
    uint32_t lanes = 0xFFFFFFFFu;
    if (!burst.beats.empty()) {
      const Beat& beat = burst.beats[n];
      lanes = uint32_t(((beat.hi - beat.lo + 1) == 32 ? 0xFFFFFFFFull : ((1ull << (beat.hi - beat.lo + 1)) - 1)) << beat.lo);
    }
    uint32_t strobe = lanes;
    if (!s.full) strobe &= uint32_t(rng_.next());
    if (rng_.chance(0.1)) strobe |= uint32_t(rng_.next()) & ~lanes;
    burst.wstrb[n] = strobe;
    burst.wuser[n] = (strobe & lanes) != 0 && rng_.chance(s.poison);
  }
}

AxiPort::BurstPtr AxiPort::build(const AxiBurst& shape) {
  auto burst = std::make_shared<Burst>();
  burst->shape = shape;
  if (shape.bad == kAxiGood) plan_beats(*burst);
  if (shape.write) plan_write_data(*burst);
  return burst;
}

void AxiPort::push_burst(const AxiBurst& shape, std::function<void(const Done&)> callback, uint64_t tag) {
  BurstPtr burst = build(shape);
  burst->callback = std::move(callback);
  burst->tag = tag;
  if (shape.write) {
    aw_queue_.push_back(burst);
    w_queue_.push_back(burst);
  } else {
    ar_queue_.push_back(burst);
  }
}

void AxiPort::push(const Req& req, std::function<void(const Done&)> callback) {
  AxiBurst shape;
  shape.write = req.op != Op::Read;
  shape.id = req.axi_id >= 0 ? req.axi_id : int(rng_.below(uint32_t(env_.traffic[port_].ids)));
  shape.addr = req.line << 6;
  shape.len = 1;
  shape.size = 5;
  shape.burst = 1;
  shape.part = req.part;
  shape.tgt = req.tgt;
  shape.stash = req.op == Op::Stash;
  if (req.op == Op::Clean) shape.op = kAxOpClean;
  if (req.op == Op::CleanInv) shape.op = kAxOpCleanInv;
  if (req.op == Op::Inv) shape.op = kAxOpInv;
  if (req.bad != kAxiGood) apply_bad(shape, req.bad);
  BurstPtr burst = build(shape);
  if (shape.write && shape.bad == kAxiGood) {
    for (int n = 0; n < 2; n++) {
      std::memcpy(burst->wdata[n].data(), req.data.data() + 32 * n, 32);
      burst->wstrb[n] = uint32_t(req.mask >> (32 * n));
      burst->wuser[n] = req.poison;
    }
  }
  burst->callback = std::move(callback);
  burst->tag = req.tag;
  if (shape.write) {
    aw_queue_.push_back(burst);
    w_queue_.push_back(burst);
  } else {
    ar_queue_.push_back(burst);
  }
}

void AxiPort::apply_bad(AxiBurst& shape, int bad) {
  shape.bad = bad;
  const uint64_t line_base = shape.addr & ~63ull;
  switch (bad) {
    case kAxiFixed: shape.burst = 0; break;
    case kAxiReservedBurst: shape.burst = 3; break;
    case kAxiWideSize: shape.size = rng_.range(6, 7); break;
    case kAxiWrapAlign:
      shape.burst = 2;
      shape.size = rng_.range(1, 5);
      shape.len = (2 << rng_.below(4)) - 1;
      shape.addr = line_base + 1 + rng_.below((1u << shape.size) - 1);
      break;
    case kAxiWrapLength: {
      static const int lengths[] = {2, 4, 5, 6, 31, 0};
      shape.burst = 2;
      shape.size = rng_.range(0, 5);
      shape.len = lengths[rng_.below(6)];
      shape.addr = line_base;
      break;
    }
    case kAxiCross4k: {
      shape.burst = 1;
      shape.size = 5;
      const uint64_t page_end = (line_base | (kPage - 1)) + 1;
      const int back = rng_.range(1, 4);
      shape.addr = page_end - 32ull * uint64_t(back);
      shape.len = back + rng_.range(0, 6);
      break;
    }
    case kAxiBadOp: shape.op = rng_.range(4, 7); break;
    case kAxiOpOnRead: shape.op = rng_.range(1, 3); break;
    case kAxiStashOnRead: shape.stash = true; break;
    case kAxiStashMaint:
      shape.stash = true;
      shape.op = rng_.range(1, 3);
      break;
    case kAxiBadPart: shape.part = rng_.range(env_.part_count, kParts - 1); break;
    default: break;
  }
}

void AxiPort::drive() {
  Vdorl_top* top = env_.top;
  if (env_.in_reset) {
    ar_valid_ = aw_valid_ = w_valid_ = r_ready_ = b_ready_ = false;
  } else {
    if (!ar_valid_ && !ar_queue_.empty() && !env_.bp_rng.chance(env_.opt.bp)) ar_valid_ = true;
    if (!aw_valid_ && !aw_queue_.empty() && !env_.bp_rng.chance(env_.opt.bp)) aw_valid_ = true;
    if (!w_valid_ && !w_queue_.empty() && !env_.bp_rng.chance(env_.opt.bp) && !rng_.chance(w_hold)) w_valid_ = true;
    r_ready_ = !stall_responses && !env_.bp_rng.chance(env_.opt.bp);
    b_ready_ = !stall_responses && !env_.bp_rng.chance(env_.opt.bp);
  }
  sig_set(top->sub_arvalid_i, port_, 1, ar_valid_);
  if (ar_valid_) {
    const AxiBurst& s = ar_queue_.front()->shape;
    sig_set(top->sub_arid_i, port_ * kSubIdW, kSubIdW, uint64_t(s.id));
    sig_set(top->sub_araddr_i, port_ * kAddrW, kAddrW, s.addr);
    sig_set(top->sub_arlen_i, port_ * 8, 8, uint64_t(s.len));
    sig_set(top->sub_arsize_i, port_ * 3, 3, uint64_t(s.size));
    sig_set(top->sub_arburst_i, port_ * 2, 2, uint64_t(s.burst));
    sig_set(top->sub_aruser_i, port_ * kAxUserW, kAxUserW, user_bits(s));
  }
  sig_set(top->sub_awvalid_i, port_, 1, aw_valid_);
  if (aw_valid_) {
    const AxiBurst& s = aw_queue_.front()->shape;
    sig_set(top->sub_awid_i, port_ * kSubIdW, kSubIdW, uint64_t(s.id));
    sig_set(top->sub_awaddr_i, port_ * kAddrW, kAddrW, s.addr);
    sig_set(top->sub_awlen_i, port_ * 8, 8, uint64_t(s.len));
    sig_set(top->sub_awsize_i, port_ * 3, 3, uint64_t(s.size));
    sig_set(top->sub_awburst_i, port_ * 2, 2, uint64_t(s.burst));
    sig_set(top->sub_awuser_i, port_ * kAxUserW, kAxUserW, user_bits(s));
  }
  sig_set(top->sub_wvalid_i, port_, 1, w_valid_);
  if (w_valid_) {
    const Burst& burst = *w_queue_.front();
    const int n = burst.next;
    sig_set_bytes(top->sub_wdata_i, port_ * kAxiDataW, burst.wdata[n].data(), 32);
    sig_set(top->sub_wstrb_i, port_ * 32, 32, burst.wstrb[n]);
    sig_set(top->sub_wlast_i, port_, 1, n == burst.shape.len);
    sig_set(top->sub_wuser_i, port_, 1, burst.wuser[n]);
  }
  sig_set(top->sub_rready_i, port_, 1, r_ready_);
  sig_set(top->sub_bready_i, port_, 1, b_ready_);
}

void AxiPort::sample() {
  Vdorl_top* top = env_.top;
  const bool arready = sig_get(top->sub_arready_o, port_, 1);
  const bool awready = sig_get(top->sub_awready_o, port_, 1);
  const bool wready = sig_get(top->sub_wready_o, port_, 1);
  const bool rvalid = sig_get(top->sub_rvalid_o, port_, 1);
  const bool bvalid = sig_get(top->sub_bvalid_o, port_, 1);
  if (env_.in_reset) {
    if ((arready || awready || wready || rvalid || bvalid) && env_.reset_checks) fail("axi port %d ready or valid during reset", port_);
    ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
    return;
  }
  if (arready || awready || wready) env_.note_accept();
  ar_fire_ = ar_valid_ && arready;
  aw_fire_ = aw_valid_ && awready;
  w_fire_ = w_valid_ && wready;
  r_fire_ = rvalid && r_ready_;
  b_fire_ = bvalid && b_ready_;
  if (r_fire_) {
    r_id_ = int(sig_get(top->sub_rid_o, port_ * kSubIdW, kSubIdW));
    r_resp_ = int(sig_get(top->sub_rresp_o, port_ * 2, 2));
    r_last_ = sig_get(top->sub_rlast_o, port_, 1);
    r_user_ = sig_get(top->sub_ruser_o, port_, 1);
    sig_get_bytes(top->sub_rdata_o, port_ * kAxiDataW, r_data_, 32);
  }
  if (b_fire_) {
    b_id_ = int(sig_get(top->sub_bid_o, port_ * kSubIdW, kSubIdW));
    b_resp_ = int(sig_get(top->sub_bresp_o, port_ * 2, 2));
  }
}

void AxiPort::issue_phase() {
  if (env_.in_reset) return;
  if (ar_fire_) {
    BurstPtr burst = ar_queue_.front();
    ar_queue_.pop_front();
    ar_valid_ = false;
    on_ar(burst);
  }
  if (aw_fire_) {
    BurstPtr burst = aw_queue_.front();
    aw_queue_.pop_front();
    aw_valid_ = false;
    on_aw(burst);
  }
  if (w_fire_) {
    BurstPtr burst = w_queue_.front();
    if (!burst->addr_done) fail("axi port %d W beat of %s accepted before its AW", port_, describe(*burst).c_str());
    w_valid_ = false;
    if (++burst->next > burst->shape.len) {
      burst->data_done = true;
      w_queue_.pop_front();
    }
  }
}

void AxiPort::response_phase() {
  if (env_.in_reset) return;
  if (r_fire_) on_r(r_id_, r_data_, r_resp_, r_last_, r_user_);
  if (b_fire_) on_b(b_id_, b_resp_);
}

void AxiPort::on_ar(const BurstPtr& burst) {
  burst->addr_done = true;
  burst->t_issue = g_now;
  burst->seq = ++ar_seq_;
  if (!first_ar) first_ar = g_now;
  if (burst->shape.bad == kAxiGood) {
    for (LinePart& part : burst->lines) {
      part.model_id = env_.model.read_begin(part.line, 8 + port_, burst->seq);
      env_.model.note_owner(part.line, burst->shape.part);
      env_.part_begin(part.line, burst->shape.part);
    }
  }
  reads_[burst->shape.id].push_back(burst);
  debug("axi %s", describe(*burst).c_str());
}

void AxiPort::on_aw(const BurstPtr& burst) {
  Burst& b = *burst;
  b.addr_done = true;
  b.t_issue = g_now;
  b.seq = ++aw_seq_;
  if (b.shape.bad == kAxiGood) {
    // gather each line's mask and data from the beats that fall in it
    for (LinePart& part : b.lines) part.need = 0;
    for (size_t n = 0; n < b.beats.size(); n++) {
      const Beat& beat = b.beats[n];
      LinePart& part = b.lines[beat.line_index];
      const uint64_t base = beat.addr & 32;
      bool strobed = false;
      for (int lane = beat.lo; lane <= beat.hi; lane++) {
        if (!((b.wstrb[n] >> lane) & 1)) continue;
        part.data[base + uint64_t(lane)] = b.wdata[n][lane];
        part.need |= 1ull << (base + uint64_t(lane));
        strobed = true;
      }
      if (b.wuser[n] && strobed) part.poison = true;
    }
    for (LinePart& part : b.lines) {
      env_.part_begin(part.line, b.shape.part);
      part.op = line_op(b.shape.op);
      part.stash = b.shape.stash && b.shape.op == kAxOpNormal && part.need == kAllBytes;
      if (part.stash) part.op = Op::Stash;
      WriteInfo info;
      info.cls = 12 + port_;
      info.seq = b.seq;
      info.part = b.shape.part;
      if (part.op == Op::Write || part.op == Op::Stash) {
        env_.model.note_owner(part.line, b.shape.part);
        info.mask = part.need;
        info.data = part.data.data();
        info.poison = part.poison;
        info.stash = part.stash;
        info.tgt = b.shape.tgt;
        part.model_id = env_.model.write_begin(part.line, info);
      } else if (part.op == Op::Inv) {
        info.mem_value = true;
        part.model_id = env_.model.write_begin(part.line, info);
      }
    }
  }
  writes_[b.shape.id].push_back(burst);
  debug("axi %s", describe(b).c_str());
}

void AxiPort::on_r(int id, const uint8_t* data, int resp, bool last, bool user) {
  last_progress = g_now;
  env_.progress();
  auto& queue = reads_[id];
  if (queue.empty()) {
    fail("axi port %d R beat for ID %d with no read outstanding", port_, id);
    return;
  }
  BurstPtr burst = queue.front();
  Burst& b = *burst;
  const int n = b.next;
  if (last != (n == b.shape.len)) fail("axi port %d RLAST %d on beat %d of %s", port_, last, n, describe(b).c_str());
  if (!b.t_first) b.t_first = g_now;
  if (open_line_id_ >= 0 && open_line_id_ != id) {
    fail("axi port %d R beat of ID %d arrives inside a line of ID %d", port_, id, open_line_id_);
  }
  open_line_id_ = -1;

  if (b.shape.bad != kAxiGood) {
    if (resp != kRespSlvErr || user || !zero32(data)) {
      fail("axi port %d refused %s beat %d has RRESP %d RUSER %d or data", port_, describe(b).c_str(), n, resp, user);
    }
  } else {
    const Beat& beat = b.beats[n];
    LinePart& part = b.lines[beat.line_index];
    if (resp != kRespOkay && resp != kRespSlvErr) fail("axi port %d RRESP %d on %s", port_, resp, describe(b).c_str());
    const bool poison = resp == kRespSlvErr;
    if (user != poison) fail("axi port %d RUSER %d with RRESP %d on %s", port_, user, resp, describe(b).c_str());
    if (part.poison_seen < 0) {
      part.poison_seen = poison;
    } else if (part.poison_seen != int(poison)) {
      fail("axi port %d beats of line %012llx disagree on poison", port_, (unsigned long long)part.line);
    }
    for (int lane = beat.lo; lane <= beat.hi; lane++) part.got[(beat.addr & 32) + uint64_t(lane)] = data[lane];
    if (++part.seen == part.beats) {
      env_.part_end(part.line, b.shape.part);
      std::string why;
      const ReadCheck check = env_.model.read_end(part.model_id, part.got.data(), part.need, part.poison_seen == 1, why);
      if (check != ReadCheck::Ok) {
        fail("axi port %d read of line %012llx (%s, sent at %llu): %s", port_, (unsigned long long)part.line,
             describe(b).c_str(), (unsigned long long)b.t_issue, why.c_str());
      }
      env_.count_good(part.line, popcount64(part.need));
      read_lines++;
    } else if (n < b.shape.len && b.beats[n + 1].line_index == beat.line_index) {
      open_line_id_ = id;
    }
  }

  if (++b.next <= b.shape.len) return;
  queue.pop_front();
  completed++;
  env_.requests_done++;
  if (b.shape.bad != kAxiGood) {
    refused++;
    env_.errors_responses++;
  }
  if (b.callback) {
    Done done;
    done.tag = b.tag;
    done.t_issue = b.t_issue;
    done.t_first = b.t_first;
    done.t_done = g_now;
    done.status = b.shape.bad ? Status::Err : Status::Ok;
    if (!b.lines.empty()) {
      done.data = b.lines[0].got;
      done.poison = b.lines[0].poison_seen == 1;
    }
    b.callback(done);
  }
}

void AxiPort::on_b(int id, int resp) {
  last_progress = g_now;
  env_.progress();
  auto& queue = writes_[id];
  if (queue.empty()) {
    fail("axi port %d B for ID %d with no write outstanding", port_, id);
    return;
  }
  BurstPtr burst = queue.front();
  queue.pop_front();
  Burst& b = *burst;
  if (!b.data_done) fail("axi port %d B for %s before its last W beat", port_, describe(b).c_str());
  Done done;
  done.tag = b.tag;
  done.t_issue = b.t_issue;
  done.t_first = g_now;
  done.t_done = g_now;

  if (b.shape.bad != kAxiGood) {
    if (resp != kRespSlvErr) fail("axi port %d refused %s answered BRESP %d", port_, describe(b).c_str(), resp);
    done.status = Status::Err;
    refused++;
    env_.errors_responses++;
  } else {
    std::set<int> allowed = {kRespOkay};
    std::vector<bool> failed(b.lines.size(), false);
    for (size_t i = 0; i < b.lines.size(); i++) {
      const LinePart& part = b.lines[i];
      if (part.op != Op::Write && part.op != Op::Stash) continue;
      const uint64_t from = b.t_issue > kErrorWindow ? b.t_issue - kErrorWindow : 0;
      const int worst = env_.mem.error_between(part.line, from, g_now);
      if (worst) {
        allowed.insert(worst);
        allowed.insert(kRespSlvErr);
        failed[i] = true;
      }
    }
    if (!allowed.count(resp)) fail("axi port %d %s answered BRESP %d", port_, describe(b).c_str(), resp);
    done.status = resp == kRespOkay ? Status::Ok : Status::MemErr;
    done.bresp = resp;
    for (size_t i = 0; i < b.lines.size(); i++) {
      LinePart& part = b.lines[i];
      env_.part_end(part.line, b.shape.part);
      if (part.op == Op::Stash) env_.stash_completed++;
      if (part.op == Op::Write || part.op == Op::Stash) {
        env_.model.write_end(part.model_id, resp != kRespOkay && failed[i]);
        env_.count_good(part.line, popcount64(part.need));
        write_lines++;
      } else if (part.op == Op::Inv) {
        env_.model.write_end(part.model_id, false);
      }
    }
  }
  completed++;
  env_.requests_done++;
  if (b.callback) b.callback(done);
}

void AxiPort::generate() {
  Traffic& traffic = env_.traffic[port_];
  if (!traffic.enabled || !traffic.pool || env_.in_reset) return;
  if (pending() >= size_t(traffic.max_pending)) return;
  if (!rng_.chance(traffic.load)) return;

  const double writes = traffic.write_full + traffic.write_part + traffic.stash + traffic.clean + traffic.clean_inv +
                        traffic.inv;
  AxiBurst shape;
  shape.write = !traffic.reads_only_channel && rng_.uniform() * (traffic.read + writes) >= traffic.read;
  if (shape.write) {
    double pick = rng_.uniform() * writes;
    if ((pick -= traffic.write_full) < 0) {
      shape.full = true;
    } else if ((pick -= traffic.write_part) < 0) {
      shape.full = false;
    } else if ((pick -= traffic.stash) < 0) {
      shape.stash = true;
      shape.full = !rng_.chance(0.1);
    } else if ((pick -= traffic.clean) < 0) {
      shape.op = kAxOpClean;
    } else if ((pick -= traffic.clean_inv) < 0) {
      shape.op = kAxOpCleanInv;
    } else {
      shape.op = kAxOpInv;
    }
    shape.poison = traffic.poison;
  }
  shape.id = int(rng_.below(uint32_t(traffic.ids)));
  shape.part = traffic.part_fixed >= 0 ? traffic.part_fixed : int(rng_.below(uint32_t(std::min(traffic.parts, env_.part_count))));
  shape.tgt = int(rng_.below(16));
  const uint64_t line = traffic.pool->pick(rng_);

  if (!rng_.chance(traffic.narrow)) {
    int lines = rng_.chance(0.7) ? 1 : (rng_.chance(0.5) ? 2 : 4);
    if ((line & 63) + uint64_t(lines) > 64) lines = 1;
    shape.addr = line << 6;
    shape.size = 5;
    shape.burst = 1;
    shape.len = 2 * lines - 1;
  } else if (rng_.chance(0.3)) {
    shape.burst = 2;
    shape.size = rng_.range(0, 5);
    const int beats = 2 << rng_.below(4);
    shape.len = beats - 1;
    const uint64_t bytes = 1ull << shape.size;
    shape.addr = ((line << 6) + uint64_t(rng_.range(0, 63))) & ~(bytes - 1);
  } else {
    shape.burst = 1;
    shape.size = rng_.range(0, 5);
    const uint64_t bytes = 1ull << shape.size;
    shape.addr = (line << 6) + uint64_t(rng_.range(0, 63));
    const uint64_t aligned = shape.addr & ~(bytes - 1);
    const uint64_t room = ((shape.addr | (kPage - 1)) + 1 - aligned) / bytes;
    const uint64_t span = rng_.chance(0.1) ? 512 : 192;
    const uint64_t cap = std::min<uint64_t>({256, room, std::max<uint64_t>(1, span / bytes)});
    shape.len = int(rng_.below(uint32_t(cap)));
  }

  if (rng_.chance(traffic.malformed)) {
    for (;;) {
      const int bad = 1 + int(rng_.below(kAxiBadKinds - 1));
      if (shape.write && (bad == kAxiOpOnRead || bad == kAxiStashOnRead)) continue;
      if (!shape.write && bad == kAxiStashMaint) continue;
      if (bad == kAxiBadPart && env_.part_count >= kParts) continue;
      apply_bad(shape, bad);
      break;
    }
  }
  push_burst(shape);
}

void AxiPort::final_checks() {
  for (const auto& entry : reads_) {
    for (const BurstPtr& burst : entry.second) {
      fail("axi port %d no data for %s sent at %llu", port_, describe(*burst).c_str(), (unsigned long long)burst->t_issue);
    }
  }
  for (const auto& entry : writes_) {
    for (const BurstPtr& burst : entry.second) {
      fail("axi port %d no B for %s sent at %llu", port_, describe(*burst).c_str(), (unsigned long long)burst->t_issue);
    }
  }
  if (!ar_queue_.empty() || !aw_queue_.empty()) {
    fail("axi port %d still holds %zu unsent bursts", port_, ar_queue_.size() + aw_queue_.size());
  }
}

void AxiPort::report() const {
  note("port %d: %llu bursts done, %llu read lines, %llu write lines, %llu refused", port_,
       (unsigned long long)completed, (unsigned long long)read_lines, (unsigned long long)write_lines,
       (unsigned long long)refused);
}

std::unique_ptr<PortDriver> make_port(Env& env, int port) { return std::make_unique<AxiPort>(env, port); }
const char* variant_name() { return "axi"; }

}  // namespace tb

#endif
