#include "ref_model.h"

#include "regs.h"

namespace tb {

namespace {
constexpr size_t kMemHistory = 16;
constexpr uint64_t kNoticeWindow = 200000;

bool same_value(const Version& a, const Version& b) {
  if (a.mask != b.mask || a.pdef != b.pdef || a.mem != b.mem) return false;
  if (a.pdef && a.poison != b.poison) return false;
  for (int i = 0; i < kLineBytes; i++) {
    if (((a.mask >> i) & 1) && a.data[i] != b.data[i]) return false;
  }
  return true;
}
}  // namespace

MemVersion MemImage::current(uint64_t line) const {
  auto it = lines_.find(line);
  if (it == lines_.end() || it->second.empty()) {
    MemVersion initial;
    initial.data = initial_line(line);
    return initial;
  }
  return it->second.back();
}

void MemImage::write(uint64_t line, const uint8_t* data, uint64_t mask, bool poison) {
  MemVersion next = current(line);
  next.time = g_now;
  for (int i = 0; i < kLineBytes; i++) {
    if ((mask >> i) & 1) next.data[i] = data[i];
  }
  if (poison) {
    next.poison = true;
  } else if (mask == kAllBytes) {
    next.poison = false;
  }
  auto& history = lines_[line];
  if (history.empty()) {
    MemVersion initial;
    initial.data = initial_line(line);
    history.push_back(initial);
  }
  history.push_back(next);
  if (history.size() > kMemHistory) history.erase(history.begin());
}

void MemImage::set_poison(uint64_t line) {
  MemVersion next = current(line);
  next.poison = true;
  next.time = g_now;
  auto& history = lines_[line];
  if (history.empty()) {
    MemVersion initial;
    initial.data = initial_line(line);
    history.push_back(initial);
  }
  history.push_back(next);
  if (history.size() > kMemHistory) history.erase(history.begin());
}

void MemImage::versions_between(uint64_t line, uint64_t t_from, uint64_t t_to,
                                std::vector<MemVersion>& out) const {
  auto it = lines_.find(line);
  if (it == lines_.end() || it->second.empty()) {
    out.push_back(current(line));
    return;
  }
  const auto& history = it->second;
  for (size_t i = 0; i < history.size(); i++) {
    const bool started = history[i].time <= t_to;
    const bool alive = i + 1 == history.size() || history[i + 1].time >= t_from;
    if (started && alive) out.push_back(history[i]);
  }
}

void MemImage::log_error(uint64_t line, bool write, int resp) {
  MemError error;
  error.time = g_now;
  error.write = write;
  error.resp = resp;
  errors_[line].push_back(error);
}

int MemImage::error_between(uint64_t line, uint64_t t_from, uint64_t t_to, bool* write_error) const {
  auto it = errors_.find(line);
  int worst = 0;
  if (write_error) *write_error = false;
  if (it == errors_.end()) return 0;
  for (const MemError& error : it->second) {
    if (error.time < t_from || error.time > t_to) continue;
    worst = std::max(worst, error.resp);
    if (write_error && error.write) *write_error = true;
  }
  return worst;
}

RefModel::LineState& RefModel::state(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineState& fresh = lines_[line];
  MemVersion memory = mem_.current(line);
  Version base;
  base.data = memory.data;
  base.mask = kAllBytes;
  base.pdef = true;
  base.poison = memory.poison;
  fresh.settled.push_back(base);
  fresh.ever_poison = memory.poison;
  return fresh;
}

// add a completed write to the set of values a later read may return
void RefModel::fold(std::vector<Version>& settled, const Version& value, bool optional) {
  Version added = value;
  if (!optional) {
    for (const Version& other : settled) {
      const bool follows = added.cls >= 0 && other.cls == added.cls && other.seq > added.seq;
      if (!follows) continue;
      added.mask &= ~other.mask;
      if (other.pdef) added.pdef = false;
    }
    for (Version& other : settled) {
      const bool precedes = other.t_done < added.t_issue ||
                            (added.cls >= 0 && other.cls == added.cls && other.seq < added.seq);
      if (!precedes) continue;
      other.mask &= ~added.mask;
      if (added.pdef) other.pdef = false;
    }
  }
  settled.erase(std::remove_if(settled.begin(), settled.end(),
                               [](const Version& v) { return v.mask == 0 && !v.pdef; }),
                settled.end());
  if (added.mask == 0 && !added.pdef) return;
  for (Version& other : settled) {
    if (!same_value(other, added)) continue;
    other.t_done = std::max(other.t_done, added.t_done);
    other.t_issue = std::min(other.t_issue, added.t_issue);
    if (other.cls != added.cls) other.cls = -1;
    other.seq = std::max(other.seq, added.seq);
    return;
  }
  settled.push_back(added);
}

uint64_t RefModel::read_begin(uint64_t line, int cls, uint64_t seq) {
  LineState& ls = state(line);
  ReadRec rec;
  rec.line = line;
  rec.t_issue = g_now;
  rec.cls = cls;
  rec.seq = seq;
  rec.snapshot = ls.settled;

  // older writes of the same ordered stream still in flight come first, unless they are retried later
  if (cls >= 0) {
    for (uint64_t write_id : ls.writes) {
      const WriteRec& write = writes_.at(write_id);
      if (write.done || write.transient || write.value.cls != cls || write.value.seq >= seq) continue;
      rec.prior.push_back(write_id);
    }
  }
  ls.read_issues.insert(g_now);
  const uint64_t id = next_id_++;
  reads_[id] = std::move(rec);
  link_claim(id, line, ClaimKind::Read);
  return id;
}

ReadCheck RefModel::read_end(uint64_t id, const uint8_t* data, uint64_t need, bool poison,
                             std::string& why) {
  auto found = reads_.find(id);
  if (found == reads_.end()) {
    why = "read not known to the model";
    return ReadCheck::BadData;
  }
  ReadRec rec = std::move(found->second);
  reads_.erase(found);
  close_claim(id, true);
  const uint64_t line = rec.line;
  LineState& ls = state(line);
  auto issue = ls.read_issues.find(rec.t_issue);
  if (issue != ls.read_issues.end()) ls.read_issues.erase(issue);
  checked_reads_++;

  std::vector<uint64_t> open;
  std::vector<Version> candidates = rec.snapshot;
  for (uint64_t write_id : rec.prior) {
    auto prior = writes_.find(write_id);
    if (prior == writes_.end()) continue;
    if (!prior->second.done && !prior->second.folded) {
      open.push_back(write_id);
      continue;
    }
    Version virtual_done = prior->second.value;
    virtual_done.t_done = rec.t_issue;
    fold(candidates, virtual_done, false);
  }
  std::vector<Version> racing;
  for (uint64_t write_id : ls.writes) {
    const WriteRec& write = writes_.at(write_id);
    if (write.value.t_issue >= g_now) continue;
    if (write.done && write.value.t_done < rec.t_issue) continue;
    if (rec.cls >= 0 && write.value.cls == rec.cls && write.value.seq > rec.seq) continue;
    if (std::find(open.begin(), open.end(), write_id) != open.end()) continue;
    racing.push_back(write.value);
  }

  if (!open.empty()) {
    defer_read(std::move(rec), std::move(candidates), std::move(racing), std::move(open), data, need, poison);
    prune(line);
    return ReadCheck::Ok;
  }
  candidates.insert(candidates.end(), racing.begin(), racing.end());
  const ReadCheck result = judge_read(line, rec.cls, candidates, g_now, data, need, poison, why);
  prune(line);
  return result;
}

ReadCheck RefModel::judge_read(uint64_t line, int cls, const std::vector<Version>& candidates, uint64_t t_end,
                               const uint8_t* data, uint64_t need, bool poison, std::string& why) {
  std::vector<Version> expanded;
  for (const Version& candidate : candidates) {
    if (!candidate.mem) {
      expanded.push_back(candidate);
      continue;
    }
    std::vector<MemVersion> memory;
    mem_.versions_between(line, candidate.t_issue, t_end, memory);
    for (const MemVersion& version : memory) {
      Version concrete;
      concrete.data = version.data;
      concrete.mask = kAllBytes;
      concrete.pdef = true;
      concrete.poison = version.poison;
      expanded.push_back(concrete);
    }
  }

  ReadCheck result = ReadCheck::Ok;
  if (poison) {
    bool allowed = false;
    for (const Version& candidate : expanded) allowed |= candidate.pdef && candidate.poison;
    if (!allowed && !poison_possible(line, t_end, cls >= 0 ? cls % kPorts : -1)) {
      why = "poison returned where the model allows only good data";
      result = ReadCheck::BadPoison;
    }
  } else {
    bool clean = false;
    for (const Version& candidate : expanded) clean |= candidate.pdef && !candidate.poison;
    if (!clean) {
      why = "good data returned where the model requires poison";
      result = ReadCheck::MissingPoison;
    }
    for (int i = 0; i < kLineBytes && result == ReadCheck::Ok; i++) {
      if (!((need >> i) & 1)) continue;
      bool match = false;
      std::string options;
      for (const Version& candidate : expanded) {
        if (!((candidate.mask >> i) & 1)) continue;
        match |= candidate.data[i] == data[i];
        if (options.size() < 40) options += strf(" %02x", candidate.data[i]);
      }
      if (!match) {
        why = strf("byte %d is %02x, model allows%s", i, data[i], options.c_str());
        result = ReadCheck::BadData;
      }
    }
    if (result == ReadCheck::BadData && !expanded.empty()) {
      why += "\n    got      " + hex_line(data, need);
      for (size_t c = 0; c < expanded.size() && c < 4; c++) {
        why += "\n    expected " + hex_line(expanded[c].data.data(), expanded[c].mask & need);
      }
    }
  }
  return result;
}

// A write that a read of the same ring port overtook may still come back as a retry, and a retried request is
// not performed, so the read is judged once every such write has its answer.
void RefModel::defer_read(ReadRec rec, std::vector<Version> base, std::vector<Version> racing,
                          std::vector<uint64_t> open, const uint8_t* data, uint64_t need, bool poison) {
  DeferredRead deferred;
  deferred.base = std::move(base);
  deferred.racing = std::move(racing);
  deferred.open = std::move(open);
  std::memcpy(deferred.data.data(), data, kLineBytes);
  deferred.need = need;
  deferred.poison = poison;
  deferred.t_end = g_now;
  const uint64_t id = next_id_++;
  for (uint64_t write_id : deferred.open) deferred_by_write_.emplace(write_id, id);
  deferred.rec = std::move(rec);
  deferred_[id] = std::move(deferred);
}

void RefModel::settle_write(uint64_t write_id, bool performed, bool uncertain) {
  auto range = deferred_by_write_.equal_range(write_id);
  if (range.first == range.second) return;
  std::vector<uint64_t> ready;
  const WriteRec* write = nullptr;
  auto found = writes_.find(write_id);
  if (found != writes_.end()) write = &found->second;
  for (auto it = range.first; it != range.second; ++it) {
    auto entry = deferred_.find(it->second);
    if (entry == deferred_.end()) continue;
    DeferredRead& deferred = entry->second;
    deferred.open.erase(std::remove(deferred.open.begin(), deferred.open.end(), write_id), deferred.open.end());
    if (write) {
      Version value = write->value;
      value.t_done = deferred.rec.t_issue;
      if (!performed) {
        deferred.skipped.push_back(value);
      } else {
        (uncertain ? deferred.maybe : deferred.taken).push_back(value);
      }
    }
    if (deferred.open.empty()) ready.push_back(it->second);
  }
  deferred_by_write_.erase(write_id);
  for (uint64_t id : ready) {
    auto entry = deferred_.find(id);
    DeferredRead deferred = std::move(entry->second);
    deferred_.erase(entry);
    deferred_judged_++;
    std::string why;
    if (!deferred.skipped.empty()) {
      deferred_retried_++;
      std::string ignored;
      if (judge_deferred(deferred, deferred.skipped, ignored) != ReadCheck::Ok) deferred_old_value_++;
    }
    if (judge_deferred(deferred, {}, why) != ReadCheck::Ok) {
      fail("read of line %012llx sent at %llu and answered at %llu, after %zu older writes of its port that were "
           "performed and %zu that were not: %s",
           (unsigned long long)deferred.rec.line, (unsigned long long)deferred.rec.t_issue,
           (unsigned long long)deferred.t_end, deferred.taken.size() + deferred.maybe.size(),
           deferred.skipped.size(), why.c_str());
    }
  }
}

ReadCheck RefModel::judge_deferred(const DeferredRead& deferred, const std::vector<Version>& also_performed,
                                   std::string& why) {
  std::vector<Version> candidates = deferred.base;
  std::vector<Version> performed = deferred.taken;
  performed.insert(performed.end(), also_performed.begin(), also_performed.end());
  for (const Version& value : performed) fold(candidates, value, false);
  for (const Version& value : deferred.maybe) fold(candidates, value, true);
  candidates.insert(candidates.end(), deferred.racing.begin(), deferred.racing.end());
  candidates.insert(candidates.end(), performed.begin(), performed.end());
  candidates.insert(candidates.end(), deferred.maybe.begin(), deferred.maybe.end());
  return judge_read(deferred.rec.line, deferred.rec.cls, candidates, deferred.t_end, deferred.data.data(),
                    deferred.need, deferred.poison, why);
}

// reset abandons the writes still waiting for their answer, so either outcome of them is accepted
void RefModel::settle_at_reset() {
  for (const auto& entry : deferred_) {
    const DeferredRead& deferred = entry.second;
    std::vector<Version> open;
    for (uint64_t write_id : deferred.open) {
      auto found = writes_.find(write_id);
      if (found == writes_.end()) continue;
      open.push_back(found->second.value);
      open.back().t_done = deferred.rec.t_issue;
    }
    std::string why;
    if (judge_deferred(deferred, open, why) == ReadCheck::Ok) continue;
    if (judge_deferred(deferred, {}, why) == ReadCheck::Ok) continue;
    fail("read of line %012llx sent at %llu and answered at %llu before a reset: %s",
         (unsigned long long)deferred.rec.line, (unsigned long long)deferred.rec.t_issue,
         (unsigned long long)deferred.t_end, why.c_str());
  }
  deferred_.clear();
  deferred_by_write_.clear();
}

void RefModel::read_drop(uint64_t id) {
  auto found = reads_.find(id);
  if (found == reads_.end()) return;
  const uint64_t line = found->second.line;
  auto& issues = state(line).read_issues;
  auto issue = issues.find(found->second.t_issue);
  if (issue != issues.end()) issues.erase(issue);
  reads_.erase(found);
  close_claim(id, false);
  prune(line);
}

uint64_t RefModel::write_begin(uint64_t line, const WriteInfo& info) {
  LineState& ls = state(line);
  WriteRec rec;
  rec.line = line;
  if (info.data) std::memcpy(rec.value.data.data(), info.data, kLineBytes);
  rec.value.mask = info.mask;
  rec.value.poison = info.poison;
  rec.value.pdef = info.poison || info.mask == kAllBytes;
  rec.value.mem = info.mem_value;
  if (info.mem_value) {
    rec.value.mask = kAllBytes;
    rec.value.pdef = true;
    rec.value.poison = false;
  }
  rec.value.t_issue = g_now;
  rec.value.cls = info.cls;
  rec.value.seq = info.seq;
  rec.stash = info.stash;
  rec.tgt = info.tgt;
  rec.part = info.part;
  if (info.poison) ls.ever_poison = true;
  const uint64_t id = next_id_++;
  writes_[id] = rec;
  ls.writes.push_back(id);
  if (info.mem_value) {
    removal_begin(line);
  } else {
    link_claim(id, line, info.mask == kAllBytes ? ClaimKind::Full : ClaimKind::Partial);
  }
  return id;
}

void RefModel::complete(WriteRec& rec, bool optional) {
  rec.done = true;
  rec.folded = true;
  rec.value.t_done = g_now;
  fold(state(rec.line).settled, rec.value, optional);
}

void RefModel::write_end(uint64_t id, bool uncertain) {
  settle_write(id, true, uncertain);
  auto found = writes_.find(id);
  if (found == writes_.end()) return;
  WriteRec& rec = found->second;
  const uint64_t line = rec.line;
  close_claim(id, !uncertain);
  if (rec.value.mem && !rec.done) removal_end(line);
  if (!rec.folded) {
    complete(rec, uncertain);
  } else {
    rec.done = true;
  }
  if (rec.stash && !rec.notified) {
    pending_notices_.push_back({line, rec.tgt, rec.part, g_now});
  }
  prune(line);
}

void RefModel::write_fail(uint64_t id) { write_drop(id); }

void RefModel::write_drop(uint64_t id) {
  settle_write(id, false, false);
  auto found = writes_.find(id);
  if (found == writes_.end()) return;
  const uint64_t line = found->second.line;
  close_claim(id, false);
  if (found->second.value.mem && !found->second.done) removal_end(line);
  auto& ids = state(line).writes;
  ids.erase(std::remove(ids.begin(), ids.end(), id), ids.end());
  writes_.erase(found);
  prune(line);
}

bool RefModel::write_notified(uint64_t id) const {
  auto found = writes_.find(id);
  return found != writes_.end() && found->second.notified;
}

// a notice completes its stash, so a read sent after it must see the data
bool RefModel::stash_notice(uint64_t line, int tgt, int part) {
  auto ls = lines_.find(line);
  if (ls != lines_.end()) {
    for (uint64_t write_id : ls->second.writes) {
      WriteRec& rec = writes_.at(write_id);
      if (!rec.stash || rec.notified || rec.done || rec.tgt != tgt || rec.part != part) continue;
      rec.notified = true;
      complete(rec, false);
      rec.done = false;
      rec.value.t_done = g_now;
      return true;
    }
  }
  for (auto it = pending_notices_.begin(); it != pending_notices_.end(); ++it) {
    if (it->line == line && it->tgt == tgt && it->part == part) {
      pending_notices_.erase(it);
      return true;
    }
  }
  return false;
}

void RefModel::maybe_poison(uint64_t line) {
  LineState& ls = state(line);
  WriteRec rec;
  rec.line = line;
  rec.value.pdef = true;
  rec.value.poison = true;
  rec.value.t_issue = g_now;
  rec.value.t_done = g_now;
  rec.done = true;
  rec.folded = true;
  ls.ever_poison = true;
  fold(ls.settled, rec.value, true);
  const uint64_t id = next_id_++;
  writes_[id] = rec;
  ls.writes.push_back(id);
  prune(line);
}

void RefModel::fill_error(uint64_t line, uint64_t window) {
  auto owner = owners_.find(line);
  if (owner != owners_.end()) owner->second.dirty_owner = -1;
  LineState& ls = state(line);
  WriteRec rec;
  rec.line = line;
  rec.value.pdef = true;
  rec.value.poison = true;
  rec.value.t_issue = g_now;
  rec.value.t_done = g_now + window;
  rec.done = true;
  rec.folded = true;
  rec.transient = true;
  const uint64_t id = next_id_++;
  writes_[id] = rec;
  ls.writes.push_back(id);
}

void RefModel::maybe_memory(uint64_t line, uint64_t t_from) {
  Version memory;
  memory.mem = true;
  memory.mask = kAllBytes;
  memory.pdef = true;
  memory.t_issue = t_from;
  memory.t_done = g_now;
  fold(state(line).settled, memory, true);
}

bool RefModel::poison_possible(uint64_t line, uint64_t t_to, int port) {
  const int slice = slice_of(line);
  if (overflow_[slice]) return true;
  if (Faults::get().tag_lost(slice, set_of(line), t_to)) return true;
  if (Faults::get().bind_poison(slice, port, line, t_to)) {
    maybe_poison(line);
    return true;
  }
  return false;
}

bool RefModel::poison_seen(uint64_t line) {
  auto it = lines_.find(line);
  return it != lines_.end() && it->second.ever_poison;
}

// The model cannot tell which markers were released, so it takes the overflow state as possible from the 16th
// failure of a slice on. Only a write to the overflow bit ends it, and a later failure may set it again.
void RefModel::write_failed(uint64_t line) {
  maybe_poison(line);
  const int slice = slice_of(line);
  if (++write_failures_[slice] >= uint32_t(kMarkerEntries)) overflow_[slice] = true;
}

void RefModel::note_owner(uint64_t line, int part) {
  const uint64_t id = next_id_++;
  Claim& claim = claims_[id];
  claim.line = line;
  claim.part = part & (kParts - 1);
  claim.t_issue = g_now;
  const bool fresh = !owners_.count(line);
  OwnerState& owner = owners_[line];
  owner.open.push_back(id);
  if (fresh) {
    owner.first_claim = id;
    owner.first_writes = owner.writes;
  } else {
    owner.first_claim = 0;
    if (owner.first_done == g_now) owner.dirty_owner = -1;
  }

  // the drivers call this next to read_begin or write_begin of the same line, in either order
  if (unlinked_request_.line == line && unlinked_request_.time == g_now) {
    claim.kind = unlinked_kind_;
    claim_of_request_[unlinked_request_.id] = id;
    unlinked_request_ = PendingLink();
    return;
  }
  unlinked_claim_ = {id, line, g_now};
}

void RefModel::link_claim(uint64_t request, uint64_t line, ClaimKind kind) {
  if (unlinked_claim_.line == line && unlinked_claim_.time == g_now) {
    auto claim = claims_.find(unlinked_claim_.id);
    if (claim != claims_.end()) {
      claim->second.kind = kind;
      claim_of_request_[request] = unlinked_claim_.id;
    }
    unlinked_claim_ = PendingLink();
    return;
  }
  unlinked_request_ = {request, line, g_now};
  unlinked_kind_ = kind;
}

// A claim that was never linked stays open, which only keeps its partition among the candidates.
void RefModel::close_claim(uint64_t request, bool performed) {
  auto link = claim_of_request_.find(request);
  if (link == claim_of_request_.end()) return;
  auto claim = claims_.find(link->second);
  claim_of_request_.erase(link);
  if (claim == claims_.end()) return;
  OwnerState& owner = owners_[claim->second.line];
  owner.open.erase(std::remove(owner.open.begin(), owner.open.end(), claim->first), owner.open.end());
  uint64_t& last = owner.closed[claim->second.part];
  last = std::max(last, g_now);

  // A full-line write or stash that met an empty line and no other request either allocated the line dirty or
  // went to memory, which would have shown as a memory write before its answer. Only a removal or a write-back of
  // that copy can come next.
  if (owner.first_claim == claim->first) {
    owner.first_claim = 0;
    owner.first_done = g_now;
    if (performed && claim->second.kind == ClaimKind::Full && owner.writes == owner.first_writes &&
        !owner.removals_open) {
      owner.dirty_owner = claim->second.part;
    }
  }
  claims_.erase(claim);
}

void RefModel::removal_begin(uint64_t line) {
  OwnerState& owner = owners_[line];
  owner.removals_open++;
  owner.dirty_owner = -1;
  owner.first_claim = 0;
}

void RefModel::removal_end(uint64_t line) {
  OwnerState& owner = owners_[line];
  if (owner.removals_open > 0) owner.removals_open--;
}

// The fill shows that the line was missing when the request of the partition was admitted, and that request was
// presented no earlier than the oldest open read or partial write of the partition. A read waits for every older
// memory write of its line, so write-backs of earlier copies have all been answered and only requests that may
// have been admitted after it can own the next copy. When that request can only be a partial write, the fill
// installs a dirty line of the partition, which a hit cannot take over and which only an invalidate removes
// without a write-back, so the next memory write of the line carries exactly that partition.
void RefModel::fill_issued(uint64_t line, int part) {
  part &= kParts - 1;
  OwnerState& owner = owners_[line];
  uint64_t t_first = ~0ull;
  bool read = false;
  for (uint64_t id : owner.open) {
    const Claim& claim = claims_.at(id);
    if (claim.part != part || claim.kind == ClaimKind::Full) continue;
    t_first = std::min(t_first, claim.t_issue);
    read |= claim.kind == ClaimKind::Read;
  }
  if (t_first == ~0ull) return;

  for (auto it = owner.closed.begin(); it != owner.closed.end();) {
    it = it->second < t_first ? owner.closed.erase(it) : std::next(it);
  }
  owner.dirty_owner = read || owner.removals_open ? -1 : part;
}

uint64_t RefModel::owner_candidates(uint64_t line, bool& exact) const {
  exact = false;
  auto found = owners_.find(line);
  if (found == owners_.end()) return 0;
  const OwnerState& owner = found->second;

  // a lost tag entry may have dropped the dirty line
  if (owner.dirty_owner >= 0 && !Faults::get().tag_lost(slice_of(line), set_of(line), g_now)) {
    exact = true;
    return 1ull << owner.dirty_owner;
  }
  uint64_t mask = 0;
  for (uint64_t id : owner.open) mask |= 1ull << claims_.at(id).part;
  for (const auto& entry : owner.closed) mask |= 1ull << entry.first;
  exact = mask && !(mask & (mask - 1));
  return mask;
}

void RefModel::owner_written(uint64_t line) {
  auto found = owners_.find(line);
  if (found == owners_.end()) return;
  found->second.dirty_owner = -1;
  found->second.writes++;
}

std::string RefModel::parts_text(uint64_t mask) {
  if (!mask) return "none";
  std::string text;
  for (int part = 0; part < kParts; part++) {
    if ((mask >> part) & 1) text += strf("%s%d", text.empty() ? "" : " ", part);
  }
  return text;
}

void RefModel::prune(uint64_t line) {
  LineState& ls = state(line);
  const uint64_t oldest = ls.read_issues.empty() ? ~0ull : *ls.read_issues.begin();
  auto& ids = ls.writes;
  ids.erase(std::remove_if(ids.begin(), ids.end(),
                           [&](uint64_t write_id) {
                             auto found = writes_.find(write_id);
                             if (found == writes_.end()) return true;
                             const WriteRec& rec = found->second;
                             if (!rec.done || rec.value.t_done >= oldest || rec.value.t_done >= g_now) return false;
                             if (rec.stash && !rec.notified && !rec.folded) return false;
                             writes_.erase(found);
                             return true;
                           }),
            ids.end());
  while (!pending_notices_.empty() && pending_notices_.front().time + kNoticeWindow < g_now) {
    pending_notices_.pop_front();
  }
}

// an invalidate by range removes each covered line, so reads after it return what memory holds
// a set-and-way or partition invalidate covers lines that the model cannot name, so each line that it may cover
// can also read back as memory from the start of the operation on
// A clean-invalidate changes no value a read may return, because a line it removes was either written back or
// keeps its poison marker.
uint64_t RefModel::maint_begin(Op op, const std::vector<uint64_t>& exact, const std::vector<uint64_t>& maybe) {
  MaintRec rec;
  rec.op = op;
  rec.t_begin = g_now;
  rec.maybe = maybe;
  if (op == Op::Inv) {
    WriteInfo info;
    info.mem_value = true;
    for (uint64_t line : exact) rec.writes.push_back(write_begin(line, info));
    for (uint64_t line : maybe) removal_begin(line);
  }
  const uint64_t id = next_id_++;
  maints_[id] = std::move(rec);
  return id;
}

void RefModel::maint_end(uint64_t id) {
  auto found = maints_.find(id);
  if (found == maints_.end()) return;
  MaintRec rec = std::move(found->second);
  maints_.erase(found);
  for (uint64_t write_id : rec.writes) write_end(write_id, false);
  for (uint64_t line : rec.maybe) {
    if (rec.op != Op::Inv) continue;
    maybe_memory(line, rec.t_begin);
    removal_end(line);
  }
}

void RefModel::lines_in_set(int slice, int set, std::vector<uint64_t>& out) const {
  for (const auto& entry : lines_) {
    if (slice_of(entry.first) == slice && set_of(entry.first) == set) out.push_back(entry.first);
  }
  std::sort(out.begin(), out.end());
}

void RefModel::reset() {
  settle_at_reset();
  maints_.clear();
  lines_.clear();
  writes_.clear();
  reads_.clear();
  pending_notices_.clear();
  for (bool& flag : overflow_) flag = false;
  for (uint32_t& count : write_failures_) count = 0;
  owners_.clear();
  claims_.clear();
  claim_of_request_.clear();
  unlinked_claim_ = PendingLink();
  unlinked_request_ = PendingLink();
  std::memset(grant_generations_, 0, sizeof(grant_generations_));
  for (auto& port : reservations_) {
    for (auto& src : port) {
      for (auto& slice : src) {
        for (Reservations& queue : slice) queue = Reservations();
      }
    }
  }
}

int RefModel::grant_generation(int port, int src, int slice) {
  uint8_t& bit = grant_generations_[port][src][slice];
  const int expected = bit;
  bit ^= 1;
  return expected;
}

void RefModel::grant_arrived(int port, int src, int slice, int generation) {
  reservations_[port][src][slice][generation & 1].arrivals.push_back(g_now);
}

RefModel::Take RefModel::take_reservation(int port, int src, int slice, int generation, uint64_t timeout) {
  constexpr uint64_t kReleaseSpan = 48;
  constexpr uint64_t kResendMargin = 64;
  Reservations& queue = reservations_[port][src][slice][generation & 1];
  while (!queue.arrivals.empty() && g_now > queue.arrivals.front() + timeout + kReleaseSpan) queue.arrivals.pop_front();
  if (queue.arrivals.empty()) {
    queue.uncertain = false;
    return Take::None;
  }
  const uint64_t arrival = queue.arrivals.front();
  queue.arrivals.pop_front();
  if (queue.uncertain) return Take::Maybe;
  if (g_now + kResendMargin > arrival + timeout) {
    queue.uncertain = true;
    return Take::Maybe;
  }
  return Take::Sure;
}

bool RefModel::claim_reservation(int port, int src, int slice, int generation, uint64_t t_sent) {
  std::deque<uint64_t>& arrivals = reservations_[port][src][slice][generation & 1].arrivals;
  for (auto it = arrivals.begin(); it != arrivals.end(); ++it) {
    if (*it + 2 < t_sent) continue;
    arrivals.erase(it);
    return true;
  }
  return false;
}

size_t RefModel::writes_open() const {
  size_t open = 0;
  for (const auto& entry : writes_) open += !entry.second.done;
  return open;
}

bool RefModel::settled_value(uint64_t line, LineData& data, bool& poison) {
  LineState& ls = state(line);
  if (ls.settled.size() != 1) return false;
  data = ls.settled[0].data;
  poison = ls.settled[0].poison;
  return !ls.settled[0].mem;
}

void RefModel::touched(std::vector<uint64_t>& out) const {
  for (const auto& entry : lines_) out.push_back(entry.first);
  std::sort(out.begin(), out.end());
}

int CeTable::find(int set, int way) const {
  for (int i = 0; i < kEntries; i++) {
    if (entries_[i].valid && entries_[i].set == set && entries_[i].way == way) return i;
  }
  return -1;
}

bool CeTable::record(int set, int way, int threshold) {
  int index = find(set, way);
  if (index >= 0 && entries_[index].retired) return false;
  if (index < 0) {
    for (int i = 0; i < kEntries && index < 0; i++) {
      if (!entries_[i].valid) index = i;
    }
  }

  // a full table gives up the live entry with the lowest count, the oldest of equal counts
  if (index < 0) {
    for (int i = 0; i < kEntries; i++) {
      const CeEntry& entry = entries_[i];
      if (entry.retired) continue;
      if (index < 0 || entry.count < entries_[index].count ||
          (entry.count == entries_[index].count && entry.order < entries_[index].order)) {
        index = i;
      }
    }
  }
  if (index < 0) {
    overflow_ = true;
    return false;
  }
  CeEntry& entry = entries_[index];
  if (!entry.valid || entry.set != set || entry.way != way) {
    entry = CeEntry();
    entry.valid = true;
    entry.set = set;
    entry.way = way;
    entry.order = next_order_++;
  }
  entry.count = std::min(entry.count + 1, kCountMax);
  if (threshold > 0 && entry.count >= threshold) {
    entry.retired = true;
    retirements_++;
    return true;
  }
  return false;
}

void CeTable::release(int set, int way) {
  const int index = find(set, way);
  if (index >= 0) entries_[index] = CeEntry();
}

uint32_t CeTable::entry_reg(int index) const {
  const CeEntry& entry = entries_[index];
  if (!entry.valid) return 0;
  return uint32_t(entry.count) << DORL_CE_COUNT_LSB | uint32_t(entry.way) << DORL_CE_WAY_LSB |
         uint32_t(entry.set) << DORL_CE_SET_LSB | (entry.retired ? DORL_CE_RETIRED : 0u) | DORL_CE_VALID;
}

uint32_t CeTable::info_reg() const {
  uint32_t valid = 0;
  uint32_t retired = 0;
  for (const CeEntry& entry : entries_) {
    valid += entry.valid;
    retired += entry.retired;
  }
  return valid << DORL_CE_INFO_VALID_LSB | retired << DORL_CE_INFO_RETIRED_LSB | (overflow_ ? DORL_CE_INFO_OVERFLOW : 0u);
}

bool MarkerTable::marked(uint64_t line) const { return std::find(lines_.begin(), lines_.end(), line) != lines_.end(); }

// A line that fails again while it is marked keeps its one entry.
bool MarkerTable::fail(uint64_t line) {
  failures_++;
  if (!logged_) {
    logged_ = true;
    first_ = line;
  }
  if (marked(line)) return true;
  if (lines_.size() >= size_t(kMarkerEntries)) {
    overflow_ = true;
    return false;
  }
  lines_.push_back(line);
  return true;
}

void MarkerTable::release(uint64_t line) { lines_.erase(std::remove(lines_.begin(), lines_.end(), line), lines_.end()); }

void MarkerTable::release_range(uint64_t first, uint64_t last) {
  lines_.erase(std::remove_if(lines_.begin(), lines_.end(), [&](uint64_t line) { return line >= first && line <= last; }),
               lines_.end());
}

uint32_t MarkerTable::count_reg() const {
  return uint32_t(lines_.size()) << DORL_MARKER_COUNT_LSB | (overflow_ ? DORL_MARKER_OVERFLOW : 0u);
}

bool MarkerTable::first_failed(uint64_t& line) const {
  line = first_;
  return logged_;
}

}  // namespace tb
