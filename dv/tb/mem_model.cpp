#include "mem_model.h"

namespace tb {

namespace {
constexpr int kAxiExOkay = 1;
constexpr int kAxiSlvErr = 2;
constexpr int kAxiDecErr = 3;
// reads admitted shortly after a failed fill may still have merged onto it
constexpr uint64_t kFillErrorWindow = 64;

// the block takes EXOKAY as SLVERR, so that is the status it may report
int failure_status(int resp) { return resp == kAxiExOkay ? kAxiSlvErr : resp; }
}  // namespace

MemModel::MemModel(Env& env) : env_(env), rng_(env.opt.seed ^ 0x3E3E3E3Eull) {}

MemModel::~MemModel() {
  if (owner_exact + owner_set) {
    note("AWUSER of %llu memory writes checked against one partition and of %llu against a set",
         (unsigned long long)owner_exact, (unsigned long long)owner_set);
  }
}

void MemModel::reset() {
  for (SliceState& st : s_) st = SliceState();
  read_resp_of_line.clear();
  write_resp_of_line.clear();
}

bool MemModel::busy() const {
  for (const SliceState& st : s_) {
    if (!st.reads.empty() || !st.aws.empty() || !st.bs.empty() || !st.beats.empty()) return true;
  }
  return false;
}

void MemModel::drive() {
  Vdorl_top* top = env_.top;
  for (int s = 0; s < kSlices; s++) {
    SliceState& st = s_[s];
    if (env_.in_reset) {
      st.ar_ready = st.aw_ready = st.w_ready = false;
    } else {
      st.ar_ready = !rng_.chance(bp);
      st.aw_ready = !rng_.chance(bp);
      st.w_ready = !rng_.chance(bp);
    }
    sig_set(top->mem_arready_i, s, 1, st.ar_ready);
    sig_set(top->mem_awready_i, s, 1, st.aw_ready);
    sig_set(top->mem_wready_i, s, 1, st.w_ready);

    if (st.r_job < 0 && !env_.in_reset) pick_r(s);
    if (st.r_job >= 0) {
      const ReadJob& job = st.reads[st.r_job];
      sig_set(top->mem_rvalid_i, s, 1, 1);
      sig_set(top->mem_rid_i, s * kMemIdW, kMemIdW, uint64_t(job.id));
      sig_set_bytes(top->mem_rdata_i, s * kAxiDataW, job.data.data() + 32 * job.beat, 32);
      sig_set(top->mem_rresp_i, s * 2, 2, uint64_t(job.resp[job.beat]));
      sig_set(top->mem_rlast_i, s, 1, job.beat == 1);
      sig_set(top->mem_ruser_i, s, 1, job.poison);
    } else {
      sig_set(top->mem_rvalid_i, s, 1, 0);
      sig_set(top->mem_rlast_i, s, 1, 0);
      sig_set(top->mem_ruser_i, s, 1, 0);
    }

    if (st.b_job < 0 && !env_.in_reset) pick_b(s);
    if (st.b_job >= 0) {
      const BJob& job = st.bs[st.b_job];
      sig_set(top->mem_bvalid_i, s, 1, 1);
      sig_set(top->mem_bid_i, s * kMemIdW, kMemIdW, uint64_t(job.id));
      sig_set(top->mem_bresp_i, s * 2, 2, uint64_t(job.resp));
    } else {
      sig_set(top->mem_bvalid_i, s, 1, 0);
    }
  }
}

void MemModel::pick_r(int slice) {
  SliceState& st = s_[slice];
  std::vector<int> ready;
  for (int i = 0; i < int(st.reads.size()); i++) {
    if (st.reads[i].ready > g_now) continue;
    if (!reorder) {
      if (st.reads[i].beat == 1) {
        st.r_job = i;
        return;
      }
      if (ready.empty()) ready.push_back(i);
      continue;
    }
    ready.push_back(i);
  }
  if (ready.empty()) return;
  st.r_job = reorder ? ready[rng_.below(uint32_t(ready.size()))] : ready[0];
}

void MemModel::pick_b(int slice) {
  SliceState& st = s_[slice];
  std::vector<int> ready;
  for (int i = 0; i < int(st.bs.size()); i++) {
    if (st.bs[i].ready <= g_now) ready.push_back(i);
  }
  if (ready.empty()) return;
  st.b_job = reorder ? ready[rng_.below(uint32_t(ready.size()))] : ready[0];
}

void MemModel::sample() {
  Vdorl_top* top = env_.top;
  for (int s = 0; s < kSlices; s++) {
    SliceState& st = s_[s];
    const bool arvalid = sig_get(top->mem_arvalid_o, s, 1);
    const bool awvalid = sig_get(top->mem_awvalid_o, s, 1);
    const bool wvalid = sig_get(top->mem_wvalid_o, s, 1);
    const bool rready = sig_get(top->mem_rready_o, s, 1);
    const bool bready = sig_get(top->mem_bready_o, s, 1);
    if (env_.in_reset) {
      if ((arvalid || awvalid || wvalid) && env_.reset_checks) fail("slice %d memory port valid during reset", s);
      st.ar_fire = st.aw_fire = st.w_fire = st.r_fire = st.b_fire = false;
      continue;
    }

    st.ar_fire = arvalid && st.ar_ready;
    if (st.ar_fire) {
      st.ar_id = int(sig_get(top->mem_arid_o, s * kMemIdW, kMemIdW));
      st.ar_addr = sig_get(top->mem_araddr_o, s * kAddrW, kAddrW);
      st.ar_user = int(sig_get(top->mem_aruser_o, s * 6, 6));
      const int len = int(sig_get(top->mem_arlen_o, s * 8, 8));
      const int size = int(sig_get(top->mem_arsize_o, s * 3, 3));
      const int burst = int(sig_get(top->mem_arburst_o, s * 2, 2));
      if (len != 1 || size != 5 || burst != 1) {
        fail("slice %d AR with len %d size %d burst %d, expected 1, 5, INCR", s, len, size, burst);
      }
    }
    st.aw_fire = awvalid && st.aw_ready;
    if (st.aw_fire) {
      st.aw_id = int(sig_get(top->mem_awid_o, s * kMemIdW, kMemIdW));
      st.aw_addr = sig_get(top->mem_awaddr_o, s * kAddrW, kAddrW);
      st.aw_user = int(sig_get(top->mem_awuser_o, s * 6, 6));
      const int len = int(sig_get(top->mem_awlen_o, s * 8, 8));
      const int size = int(sig_get(top->mem_awsize_o, s * 3, 3));
      const int burst = int(sig_get(top->mem_awburst_o, s * 2, 2));
      if (len != 1 || size != 5 || burst != 1) {
        fail("slice %d AW with len %d size %d burst %d, expected 1, 5, INCR", s, len, size, burst);
      }
    }
    st.w_fire = wvalid && st.w_ready;
    if (st.w_fire) {
      sig_get_bytes(top->mem_wdata_o, s * kAxiDataW, st.w_beat.data, 32);
      st.w_beat.strobe = uint32_t(sig_get(top->mem_wstrb_o, s * 32, 32));
      st.w_beat.last = sig_get(top->mem_wlast_o, s, 1);
      st.w_beat.user = sig_get(top->mem_wuser_o, s, 1);
    }
    const bool rvalid = st.r_job >= 0;
    const bool bvalid = st.b_job >= 0;
    if (env_.init_done && ((rvalid && !rready) || (bvalid && !bready))) {
      fail("slice %d holds off memory responses (rready %d bready %d)", s, rready, bready);
    }
    st.r_fire = rvalid && rready;
    st.b_fire = bvalid && bready;
  }
}

void MemModel::process() {
  if (env_.in_reset) return;
  for (int s = 0; s < kSlices; s++) {
    SliceState& st = s_[s];
    if (st.ar_fire) accept_ar(s);
    if (st.aw_fire) accept_aw(s);
    if (st.w_fire) accept_w(s);

    if (st.r_fire) {
      ReadJob& job = st.reads[st.r_job];
      read_bytes += 32;
      if (job.resp[job.beat] != 0 && (job.beat == 1 || job.resp[1] == 0)) {
        env_.mem.log_error(job.line, false, failure_status(std::max(job.resp[0], job.resp[1])));
      }
      if (job.beat == 0 && (job.resp[0] | job.resp[1]) != 0) env_.model.fill_error(job.line, kFillErrorWindow);
      if (job.beat == 0) {
        job.beat = 1;
      } else {
        st.read_ids &= ~(1ull << job.id);
        st.reads.erase(st.reads.begin() + st.r_job);
      }
      st.r_job = -1;
    }

    if (st.b_fire) {
      BJob job = st.bs[st.b_job];
      st.bs.erase(st.bs.begin() + st.b_job);
      st.b_job = -1;
      st.write_ids &= ~(1ull << job.id);
      if (--st.write_lines[job.line] <= 0) st.write_lines.erase(job.line);
      write_cycles_of_line[job.line] = g_now - job.t_aw;
      if (job.resp != 0) {
        env_.mem.log_error(job.line, true, failure_status(job.resp));
        env_.model.write_failed(job.line);
      }
    }
  }
}

void MemModel::accept_ar(int slice) {
  SliceState& st = s_[slice];
  const uint64_t line = st.ar_addr >> 6;
  if (st.ar_addr & 63) fail("slice %d AR address %llx is not line-aligned", slice, (unsigned long long)st.ar_addr);
  if (slice_of(line) != slice) fail("slice %d AR for line %llx whose home slice is %d", slice, (unsigned long long)line, slice_of(line));
  if (st.ar_id >= kMemReadIds) fail("slice %d ARID %d above the tracker count", slice, st.ar_id);
  if ((st.read_ids >> st.ar_id) & 1) fail("slice %d ARID %d reused before its data returned", slice, st.ar_id);
  if (st.write_lines.count(line)) {
    fail("slice %d read of line %llx issued while a write of it waits for its B response", slice, (unsigned long long)line);
  }
  st.read_ids |= 1ull << (st.ar_id & 63);
  if (!env_.part_inflight(line, st.ar_user)) {
    fail("slice %d AR for line %llx carries partition %d, which no request in flight for the line has", slice,
         (unsigned long long)line, st.ar_user);
  }
  env_.model.fill_issued(line, st.ar_user);

  ReadJob job;
  job.id = st.ar_id;
  job.line = line;
  if (rng_.chance(poison_rate)) {
    env_.mem.set_poison(line);
    env_.model.maybe_poison(line);
    poisoned++;
  }
  const MemVersion memory = env_.mem.current(line);
  job.data = memory.data;
  job.poison = memory.poison;
  auto scripted = read_resp_of_line.find(line);
  if (scripted != read_resp_of_line.end()) {
    job.resp[0] = scripted->second[0];
    job.resp[1] = scripted->second[1];
    read_resp_of_line.erase(scripted);
    if (job.resp[0] || job.resp[1]) read_errors++;
  } else if (rng_.chance(err_read)) {
    const int resp = error_resp ? error_resp : rng_.chance(0.5) ? kAxiSlvErr : kAxiDecErr;
    const int which = int(rng_.below(3));
    job.resp[0] = which != 1 ? resp : 0;
    job.resp[1] = which != 0 ? resp : 0;
    read_errors++;
  }
  uint64_t delay = uint64_t(latency);
  if (reorder) delay += rng_.below(uint32_t(latency / 2 + 4));
  job.ready = g_now + delay;
  debug("mem slice %d AR id %d line %llx part %d resp %d/%d poison %d", slice, job.id, (unsigned long long)line,
        st.ar_user, job.resp[0], job.resp[1], job.poison);
  st.reads.push_back(job);
  reads++;
  reads_by_part[st.ar_user & (kParts - 1)]++;
  reads_of_line[line]++;
}

void MemModel::accept_aw(int slice) {
  SliceState& st = s_[slice];
  const uint64_t line = st.aw_addr >> 6;
  if (st.aw_addr & 63) fail("slice %d AW address %llx is not line-aligned", slice, (unsigned long long)st.aw_addr);
  if (slice_of(line) != slice) fail("slice %d AW for line %llx whose home slice is %d", slice, (unsigned long long)line, slice_of(line));
  if (st.aw_id >= kMemWriteIds) fail("slice %d AWID %d above the write-buffer size", slice, st.aw_id);
  if ((st.write_ids >> st.aw_id) & 1) fail("slice %d AWID %d reused before its B response", slice, st.aw_id);
  if (st.write_lines.count(line)) {
    fail("slice %d write of line %llx issued while an older write of it waits for its B response", slice,
         (unsigned long long)line);
  }
  bool exact = false;
  const uint64_t owners = env_.model.owner_candidates(line, exact);
  (exact ? owner_exact : owner_set)++;
  if (!((owners >> (st.aw_user & (kParts - 1))) & 1)) {
    fail("slice %d write of line %llx carries AWUSER %d, but the owner or requester is %s%s", slice,
         (unsigned long long)line, st.aw_user, exact ? "" : "one of: ", RefModel::parts_text(owners).c_str());
  }
  env_.model.owner_written(line);
  st.write_ids |= 1ull << (st.aw_id & 63);
  st.write_lines[line]++;
  awuser_of_line[line] = st.aw_user;

  WriteJob job;
  job.id = st.aw_id;
  job.line = line;
  job.part = st.aw_user;
  job.t_aw = g_now;
  st.aws.push_back(job);
  std::deque<WriteBeat> early;
  early.swap(st.beats);
  for (const WriteBeat& beat : early) accept_beat(slice, beat);
}

void MemModel::accept_w(int slice) { accept_beat(slice, s_[slice].w_beat); }

void MemModel::accept_beat(int slice, const WriteBeat& w_beat) {
  SliceState& st = s_[slice];
  WriteJob* job = nullptr;
  for (WriteJob& candidate : st.aws) {
    if (candidate.beats < 2) {
      job = &candidate;
      break;
    }
  }
  if (!job) {
    st.beats.push_back(w_beat);
    return;
  }
  const int index = job->beats;
  if (w_beat.last != (index == 1)) fail("slice %d WLAST %d on beat %d", slice, w_beat.last, index);
  for (int i = 0; i < 32; i++) {
    if (!((w_beat.strobe >> i) & 1)) continue;
    job->data[32 * index + i] = w_beat.data[i];
    job->mask |= 1ull << (32 * index + i);
  }
  job->user[index] = w_beat.user;
  job->beats++;
  if (job->beats == 2) {
    WriteJob done = *job;
    for (auto it = st.aws.begin(); it != st.aws.end(); ++it) {
      if (&*it == job) {
        st.aws.erase(it);
        break;
      }
    }
    finish_write(slice, done);
  }
}

void MemModel::finish_write(int slice, WriteJob& job) {
  if (job.user[0] != job.user[1]) {
    fail("slice %d write of line %llx has WUSER %d then %d", slice, (unsigned long long)job.line, job.user[0],
         job.user[1]);
  }
  const bool poison = job.user[0] || job.user[1];
  if (poison) {
    poison_writes++;
    if (!env_.model.poison_seen(job.line) && !env_.model.poison_possible(job.line, g_now)) {
      fail("slice %d writes line %llx to memory with poison that nothing explains", slice,
           (unsigned long long)job.line);
    }
  }
  debug("mem slice %d write id %d line %llx mask %016llx poison %d", slice, job.id, (unsigned long long)job.line,
        (unsigned long long)job.mask, poison);
  BJob b;
  b.id = job.id;
  b.line = job.line;
  b.t_aw = job.t_aw;
  auto scripted = write_resp_of_line.find(job.line);
  if (scripted != write_resp_of_line.end()) {
    b.resp = scripted->second;
    write_resp_of_line.erase(scripted);
  } else if (rng_.chance(err_write)) {
    b.resp = error_resp ? error_resp : rng_.chance(0.5) ? kAxiSlvErr : kAxiDecErr;
  }
  if (b.resp) {
    write_errors++;
  } else {
    env_.mem.write(job.line, job.data.data(), job.mask, poison);
  }
  uint64_t delay = uint64_t(latency / 2);
  if (reorder) delay += rng_.below(uint32_t(latency / 2 + 4));
  b.ready = g_now + delay;
  s_[slice].bs.push_back(b);
  writes++;
  writes_of_line[job.line]++;
}

}  // namespace tb
