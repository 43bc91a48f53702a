#include "gdv_model_mirror.h"

#include <algorithm>

#include "gdv_model_util.h"

namespace gdv {
namespace model {

namespace {

constexpr uint32_t kSaturated = 0xFFFFFFFFu;

uint32_t saturating_add(uint32_t value) { return value == kSaturated ? value : value + 1; }

}  // namespace

const char* state_name(MirrorState state) {
  switch (state) {
    case MirrorState::off:
      return "OFF";
    case MirrorState::sync:
      return "SYNC";
    case MirrorState::broken:
      return "BROKEN";
  }
  return "?";
}

const char* treatment_name(Treatment treatment) {
  switch (treatment) {
    case Treatment::pending:
      return "pending";
    case Treatment::plain:
      return "plain";
    case Treatment::mirrored:
      return "mirrored";
    case Treatment::broken:
      return "broken";
  }
  return "?";
}

std::unique_ptr<MirrorModel> make_mirror_model() { return std::make_unique<MirrorModel>(); }

MirrorModel::MirrorModel() {
  during_ = regs_;
  during_prev_ = regs_;
}

void MirrorModel::fail(uint64_t cycle, const std::string& what) {
  ++mismatches_;
  if (errors_.size() < 64) errors_.push_back("mirror cycle " + std::to_string(cycle) + ": " + what);
}

std::string MirrorModel::describe(const MirrorWrite& write) const {
  return "write " + std::to_string(write.index) + " (ID " + std::to_string(write.awid) + ", " + hex(write.addr) + ", " +
         treatment_name(write.treatment) + ")";
}

MirrorWrite* MirrorModel::find(uint64_t index) {
  if (index < index_base_ || index >= index_base_ + writes_.size()) return nullptr;
  return &writes_[index - index_base_];
}

const MirrorWrite* MirrorModel::write(uint64_t index) const {
  if (index < index_base_ || index >= index_base_ + writes_.size()) return nullptr;
  return &writes_[index - index_base_];
}

const MirrorWrite* MirrorModel::last_write_to(uint64_t addr) const {
  auto found = local_last_.find((addr & kMirrorLocalMask) / kMemBeatBytes);
  if (found == local_last_.end()) return nullptr;
  const uint64_t entry = found->second[addr % kMemBeatBytes];
  return entry ? write(entry - 1) : nullptr;
}

const MirrorWrite* MirrorModel::latest_write(uint64_t addr, uint32_t awid) const {
  for (auto write = writes_.rbegin(); write != writes_.rend(); ++write) {
    if (write->addr == addr && write->awid == awid) return &*write;
  }
  return nullptr;
}

bool MirrorModel::byte_of(const MirrorWrite& write, uint64_t addr, uint8_t& value) const {
  const uint64_t first = write.addr & ~uint64_t{63};
  if (addr < first) return false;
  const uint64_t beat = (addr - first) / kMemBeatBytes;
  if (beat >= write.beats.size()) return false;
  const int lane = static_cast<int>(addr % kMemBeatBytes);
  if (!((write.beats[beat].strb >> lane) & 1)) return false;
  value = write.beats[beat].data[lane];
  return true;
}

uint64_t MirrorModel::expiry_due(int id) const {
  if (link_wait_[id].empty()) return kNoCycle;
  const MirrorWrite* oldest = write(link_wait_[id].front());
  return oldest ? oldest->leave + regs_.timeout + 1 : kNoCycle;
}

void MirrorModel::check_reset(uint64_t cycle, const char* what) {
  if (in_reset_ || cycle <= release_) fail(cycle, std::string(what) + " while the engine is in reset");
}

// reset

void MirrorModel::on_reset(const ResetEvent& event) {
  if (!event.asserted) {
    in_reset_ = false;
    release_ = event.cycle;
    stepped_ = event.cycle;
    return;
  }
  if (started_ && !in_reset_) catch_up(event.cycle, true);
  started_ = true;
  in_reset_ = true;
  ++epoch_;
  writes_.clear();
  index_base_ = next_index_;
  next_bridge_w_ = next_index_;
  next_leave_ = next_index_;
  next_stage2_ = next_index_;
  next_link_ = next_index_;
  next_local_ = next_index_;
  any_left_ = false;
  early_bridge_w_.clear();
  early_fabric_w_.clear();
  early_link_w_.clear();
  fabric_w_order_.clear();
  link_w_order_.clear();
  leaves_.clear();
  for (int id = 0; id < kMirrorIds; ++id) {
    ring_[id].clear();
    fabric_wait_[id].clear();
    link_wait_[id].clear();
    owed_writes_[id].clear();
    link_unanswered_[id].clear();
    owed_[id] = 0;
    last_bridge_b_[id] = 0;
  }
  table_.clear();
  table_count_ = 0;
  freed_.clear();
  link_b_.clear();
  link_b_writes_.clear();

  bridge_b_.clear();
  apb_.clear();
  reads_.clear();
  read_data_.clear();
  local_last_.clear();
  regs_ = MirrorRegs{};
  regs_.link_up = level_at(link_levels_, event.cycle, link_initial_);
  during_ = regs_;
  during_prev_ = regs_;
  stepped_ = event.cycle;
}

bool MirrorModel::level_at(const Levels& history, uint64_t cycle, bool initial) {
  bool level = initial;
  for (const auto& change : history) {
    if (change.first > cycle) break;
    level = change.second;
  }
  return level;
}

void MirrorModel::prune_levels(Levels& history, uint64_t cycle, bool& initial) {
  size_t drop = 0;
  while (drop < history.size() && history[drop].first + 2 < cycle) initial = history[drop++].second;
  if (drop) history.erase(history.begin(), history.begin() + static_cast<long>(drop));
}

// events are stepped a cycle late, because the fabric AW of cycle c + 1 shows the write that left the check in c

void MirrorModel::catch_up(uint64_t cycle, bool own_events) {
  if (in_reset_) return;
  const uint64_t last = own_events ? cycle - 1 : cycle - 2;
  if (cycle < 2) return;
  while (stepped_ < last) step(++stepped_);
}

// bridge side

void MirrorModel::on_bmem_aw(const AddrEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "bridge AW accepted");
  MirrorWrite write;
  write.index = next_index_++;
  write.awid = event.id;
  write.id = static_cast<int>(event.id & 3);
  write.addr = event.addr;
  write.len = event.len;
  write.size = event.size;
  write.burst = event.burst;
  write.persistent = event.user & 1;
  write.bridge_aw = event.cycle;
  writes_.push_back(write);
  ++stats_.writes;
  if (((event.addr & kMirrorLocalMask) >> kMirrorBlockShift) !=
      (((event.addr & kMirrorLocalMask) + 64ull * event.len) >> kMirrorBlockShift)) {
    fail(event.cycle, "bridge write to " + hex(event.addr) + " crosses a 256-byte block");
  }
  while (!early_bridge_w_.empty()) {
    MemWEvent beat = early_bridge_w_.front();
    early_bridge_w_.pop_front();
    on_bmem_w(beat);
  }
}

void MirrorModel::on_bmem_w(const MemWEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "bridge W accepted");
  MirrorWrite* write = find(next_bridge_w_);
  if (!write) {
    fail(event.cycle, "bridge W beat accepted before the AW of its write");
    early_bridge_w_.push_back(event);
    return;
  }
  write->beats.push_back(event);
  const bool final_beat = write->beats.size() == size_t(write->len) + 1;
  if (event.last != final_beat) fail(event.cycle, "bridge WLAST out of place in " + describe(*write));
  if (final_beat) ++next_bridge_w_;
}

void MirrorModel::on_bmem_b(const BEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "B to the bridge");
  bridge_b_.push_back(event);
}

void MirrorModel::on_bmem_ar(const AddrEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "bridge AR accepted");
  reads_.push_back(event);
}

void MirrorModel::on_bmem_r(const MemREvent& event) {
  catch_up(event.cycle, false);
  if (read_data_.empty()) {
    fail(event.cycle, "R beat to the bridge that the fabric never sent");
    return;
  }
  const MemREvent source = read_data_.front();
  read_data_.pop_front();
  if (source.id != event.id || source.data != event.data || source.resp != event.resp || source.last != event.last)
    fail(event.cycle, "R beat to the bridge differs from the fabric's beat of cycle " + std::to_string(source.cycle));
  if (event.cycle > source.cycle + 2)
    fail(event.cycle, "R beat of cycle " + std::to_string(source.cycle) + " passed on more than 2 cycles late");
}

// fabric side

void MirrorModel::on_mem_aw(const AddrEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "fabric AW issued");
  MirrorWrite* write = find(next_leave_);
  if (!write) {
    fail(event.cycle, "fabric AW to " + hex(event.addr) + " for no write of the bridge");
    return;
  }
  ++next_leave_;
  if (event.id != write->awid || event.addr != write->addr || event.len != write->len || event.size != write->size ||
      event.burst != write->burst || (event.user & 1) != write->persistent) {
    fail(event.cycle, "fabric AW (ID " + std::to_string(event.id) + ", " + hex(event.addr) + ", len " +
                          std::to_string(event.len) + ", user " + std::to_string(event.user) + ") differs from " +
                          describe(*write));
  }
  write->fabric_aw = event.cycle;
  write->fabric_serial = event.serial;
  fabric_wait_[write->id].push_back(write->index);
  fabric_w_order_.push_back(write->index);
  leaves_.emplace_back(event.cycle - 1, write->index);
  drain_fabric_w();
}

void MirrorModel::on_mem_w(const MemWEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "fabric W issued");
  early_fabric_w_.push_back(event);
  drain_fabric_w();
}

void MirrorModel::drain_fabric_w() {
  while (!early_fabric_w_.empty() && !fabric_w_order_.empty()) {
    const MemWEvent event = early_fabric_w_.front();
    MirrorWrite* write = find(fabric_w_order_.front());
    if (!write) return;
    early_fabric_w_.pop_front();
    const int beat = write->fabric_beats++;
    if (strict_ && event.cycle < write->fabric_aw)
      fail(event.cycle, "fabric W beat offered before the AW of " + describe(*write));
    if (beat >= static_cast<int>(write->beats.size())) {
      fail(event.cycle,
           "fabric W beat " + std::to_string(beat) + " of " + describe(*write) + " before the bridge gave it");
    } else {
      const MemWEvent& source = write->beats[beat];
      if (source.data != event.data || source.strb != event.strb)
        fail(event.cycle, "fabric W beat " + std::to_string(beat) + " of " + describe(*write) + " differs");
    }
    if (event.last != (beat == write->len)) fail(event.cycle, "fabric WLAST out of place in " + describe(*write));
    if (beat == write->len) fabric_w_order_.pop_front();
  }
}

void MirrorModel::on_mem_b(const BEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "fabric B taken");
  const int id = static_cast<int>(event.id & 3);
  MirrorWrite* write = fabric_wait_[id].empty() ? nullptr : find(fabric_wait_[id].front());
  if (!write) {
    fail(event.cycle, "fabric B of ID " + std::to_string(event.id) + " with no write waiting for it");
    return;
  }
  fabric_wait_[id].pop_front();
  write->fabric_b = event.cycle;
  write->fabric_resp = event.resp;
}

void MirrorModel::on_mem_ar(const AddrEvent& event) {
  catch_up(event.cycle, false);
  check_reset(event.cycle, "fabric AR issued");
  if (reads_.empty()) {
    fail(event.cycle, "fabric AR to " + hex(event.addr) + " that the bridge never issued");
    return;
  }
  const AddrEvent source = reads_.front();
  reads_.pop_front();
  if (source.id != event.id || source.addr != event.addr || source.len != event.len || source.size != event.size ||
      source.burst != event.burst)
    fail(event.cycle, "fabric AR differs from the bridge's AR of cycle " + std::to_string(source.cycle));
  if (strict_ && event.cycle > source.cycle + 2)
    fail(event.cycle, "bridge AR of cycle " + std::to_string(source.cycle) + " passed on more than 2 cycles late");
}

void MirrorModel::on_mem_r(const MemREvent& event) {
  catch_up(event.cycle, false);
  read_data_.push_back(event);
}

// link side

void MirrorModel::on_mirror_link_up(const LevelEvent& event) {
  catch_up(event.cycle, true);
  link_levels_.emplace_back(event.cycle, event.level);
}

void MirrorModel::on_mirror_irq(const LevelEvent& event) {
  catch_up(event.cycle, true);
  irq_levels_.emplace_back(event.cycle, event.level);
}

void MirrorModel::on_mirror_apb(const ApbEvent& event) {
  catch_up(event.cycle, true);
  check_reset(event.cycle, "engine APB access completed");
  apb_.push_back(event);
}

void MirrorModel::on_link_aw(const AddrEvent& event) {
  catch_up(event.cycle, true);
  check_reset(event.cycle, "link AW issued");
  // the next mirrored write in the order the writes left the check
  while (next_link_ < next_stage2_) {
    const MirrorWrite* candidate = find(next_link_);
    if (candidate && candidate->mirrored()) break;
    ++next_link_;
  }
  MirrorWrite* write = next_link_ < next_stage2_ ? find(next_link_) : nullptr;
  if (!write) {
    fail(event.cycle, "link AW to " + hex(event.addr) + " for no mirrored write");
    return;
  }
  ++next_link_;
  ++stats_.link_aw;
  const uint64_t expected = (uint64_t(write->base) << 52) | (write->addr & kMirrorLocalMask);
  if (event.addr != expected || event.id != write->awid || event.len != write->len || event.size != write->size ||
      event.burst != write->burst || (event.user & 1) != 1) {
    fail(event.cycle, "link AW (ID " + std::to_string(event.id) + ", " + hex(event.addr) + ", len " +
                          std::to_string(event.len) + ", user " + std::to_string(event.user) + ") for " +
                          describe(*write) + ", expected address " + hex(expected));
  }
  write->link_aw = event.cycle;
  write->link_serial = event.serial;
  link_unanswered_[write->id].push_back(write->index);
  link_w_order_.push_back(write->index);
  drain_link_w();
}

void MirrorModel::on_link_w(const MemWEvent& event) {
  catch_up(event.cycle, true);
  check_reset(event.cycle, "link W issued");
  early_link_w_.push_back(event);
  drain_link_w();
}

void MirrorModel::drain_link_w() {
  while (!early_link_w_.empty() && !link_w_order_.empty()) {
    const MemWEvent event = early_link_w_.front();
    MirrorWrite* write = find(link_w_order_.front());
    if (!write) return;
    early_link_w_.pop_front();
    const int beat = write->link_beats++;
    if (beat == 0) write->link_first_w = event.cycle;
    if (strict_ && event.cycle < write->link_aw)
      fail(event.cycle, "link W beat offered before the AW of " + describe(*write));
    if (beat >= static_cast<int>(write->beats.size())) {
      fail(event.cycle,
           "link W beat " + std::to_string(beat) + " of " + describe(*write) + " before the bridge gave it");
    } else {
      const MemWEvent& source = write->beats[beat];
      if (source.data != event.data || source.strb != event.strb)
        fail(event.cycle, "link W beat " + std::to_string(beat) + " of " + describe(*write) + " differs");
    }
    if (event.last != (beat == write->len)) fail(event.cycle, "link WLAST out of place in " + describe(*write));
    if (beat == write->len) {
      write->link_last_w = event.cycle;
      link_w_order_.pop_front();
      note_partner(*write);
    }
  }
}

void MirrorModel::on_link_b(const BEvent& event) {
  catch_up(event.cycle, true);
  check_reset(event.cycle, "link B taken");
  const int id = static_cast<int>(event.id & 3);
  // the link keeps the order of each ID, so the B answers the ID's oldest unanswered link burst
  MirrorWrite* write = link_unanswered_[id].empty() ? nullptr : find(link_unanswered_[id].front());
  if (!write) {
    fail(event.cycle, "link B of ID " + std::to_string(event.id) + " with no link burst outstanding (controller)");
    return;
  }
  link_unanswered_[id].pop_front();
  write->link_b = event.cycle;
  write->link_resp = event.resp;
  if (write->link_record < link_records_.size()) {
    link_records_[write->link_record].b_cycle = event.cycle;
    link_records_[write->link_record].resp = event.resp;
  }
  link_b_.push_back(event);
  link_b_writes_.push_back(write->index);
}

// one cycle of the engine

void MirrorModel::step(uint64_t cycle) {
  during_prev_ = during_;
  during_ = regs_;
  const MirrorState state = regs_.state;
  const uint64_t table_at_start = table_count_;
  std::array<size_t, kMirrorIds> ring_at_start{};
  for (int id = 0; id < kMirrorIds; ++id) ring_at_start[id] = ring_[id].size();

  // interrupt of the cycle, from the flops of the one before
  const bool irq_expected = (during_prev_.status & during_prev_.irq_enable) != 0;
  const bool irq_seen = level_at(irq_levels_, cycle, irq_initial_);
  if (irq_expected != irq_seen && cycle > release_ + 2) {
    if (irq_mismatch_since_ == kNoCycle) {
      fail(cycle, std::string("mirror_irq is ") + (irq_seen ? "high" : "low") + ", expected " +
                      (irq_expected ? "high" : "low"));
      irq_mismatch_since_ = cycle;
    }
  } else {
    irq_mismatch_since_ = kNoCycle;
  }

  // timeouts, found before this cycle's link B is matched
  std::array<bool, kMirrorIds> expired{};
  expire(cycle, expired);

  bool link_err = false;
  std::array<bool, kMirrorIds> matched{};
  match_link(cycle, link_err, matched);

  const bool link_down = !level_at(link_levels_, cycle - 1, link_initial_);
  bool any_expired = false;
  for (bool flag : expired) any_expired = any_expired || flag;
  uint32_t events = 0;
  const bool broke = state == MirrorState::sync && (link_err || any_expired || link_down);
  MirrorBreak record;
  if (broke) {
    if (link_err) events |= mirror_reg::kLinkErr;
    if (any_expired) events |= mirror_reg::kTimeoutBit;
    if (link_down) events |= mirror_reg::kLinkDown;
    record.cycle = cycle;
    record.causes = events;
    record.matched = matched;
    for (int id = 0; id < kMirrorIds; ++id) fail_waiting(id, cycle, record.failed);
    ++stats_.breaks;
  }
  for (int id = 0; id < kMirrorIds; ++id) {
    if (!expired[id]) continue;
    MirrorExpiry expiry;
    expiry.cycle = cycle;
    expiry.id = id;
    expiry.state = state;
    expiry.matched = matched[id];
    if (!broke) fail_waiting(id, cycle, expiry.failed);
    if (state != MirrorState::sync) {
      events |= mirror_reg::kStaleTimeout;
      ++stats_.stale_timeouts;
    }
    ++stats_.timeouts;
    expiries_.push_back(expiry);
  }
  const MirrorState after_break = broke ? MirrorState::broken : state;

  // B to the bridge
  bool bridge_handshake = false;
  while (!bridge_b_.empty() && bridge_b_.front().cycle <= cycle) {
    const BEvent event = bridge_b_.front();
    bridge_b_.pop_front();
    bridge_handshake = true;
    bool missed = false;
    bridge_b(event, missed);
    if (missed) {
      events |= mirror_reg::kMissedBit;
      regs_.missed = saturating_add(regs_.missed);
    }
  }
  if (strict_) check_bridge_b_due(cycle, bridge_handshake);

  // overlap check, stage 2
  if (!leaves_.empty() && leaves_.front().first < cycle) {
    fail(cycle, "model lost the leave of write " + std::to_string(leaves_.front().second));
    leaves_.pop_front();
  }
  if (!leaves_.empty() && leaves_.front().first == cycle) {
    MirrorWrite* write = find(leaves_.front().second);
    leaves_.pop_front();
    if (write) leave(*write, cycle, after_break);
  } else {
    stage2_hold(cycle, after_break, table_at_start, ring_at_start);
  }

  // firmware
  MirrorState next = after_break;
  uint32_t cleared = 0;
  bool en_cleared = false;
  while (!apb_.empty() && apb_.front().cycle <= cycle) {
    const ApbEvent event = apb_.front();
    apb_.pop_front();
    apb(event, next, cleared, en_cleared);
  }
  if (broke) {
    record.en_cleared = en_cleared;
    breaks_.push_back(record);
  }

  regs_.status = (regs_.status & ~cleared) | events;
  regs_.state = next;
  regs_.link_up = level_at(link_levels_, cycle, link_initial_);
  regs_.owed_low = regs_.owed;
  for (size_t index = 0; index < link_b_.size(); ++index) {
    if (link_b_[index].cycle != cycle) continue;
    if (regs_.outstanding_low) --regs_.outstanding_low;
    const MirrorWrite* answered = write(link_b_writes_[index]);
    if (answered && answered->failed && regs_.owed_low) --regs_.owed_low;
  }

  // freed table entries still counted for this cycle's compare
  for (uint64_t index : freed_) {
    const MirrorWrite* write_done = write(index);
    if (!write_done) continue;
    auto found = table_.find(write_done->block());
    if (found == table_.end()) continue;
    auto& entries = found->second;
    entries.erase(std::remove(entries.begin(), entries.end(), index), entries.end());
    if (entries.empty()) table_.erase(found);
    if (table_count_) --table_count_;
  }
  freed_.clear();

  note_locals();
  prune_levels(link_levels_, cycle, link_initial_);
  prune_levels(irq_levels_, cycle, irq_initial_);
}

void MirrorModel::expire(uint64_t cycle, std::array<bool, kMirrorIds>& expired) {
  for (int id = 0; id < kMirrorIds; ++id) {
    if (link_wait_[id].empty()) continue;
    const MirrorWrite* oldest = write(link_wait_[id].front());
    if (!oldest) continue;
    const uint64_t due = oldest->leave + uint64_t(regs_.timeout) + 1;
    if (due == cycle) expired[id] = true;
    if (due < cycle) fail(cycle, "timeout of " + describe(*oldest) + " passed unnoticed at " + std::to_string(due));
  }
}

void MirrorModel::match_link(uint64_t cycle, bool& link_err, std::array<bool, kMirrorIds>& matched) {
  while (!link_b_.empty() && link_b_.front().cycle < cycle) {
    const BEvent event = link_b_.front();
    const uint64_t index = link_b_writes_.front();
    link_b_.pop_front();
    link_b_writes_.pop_front();
    if (event.cycle + 1 != cycle)
      fail(cycle, "model matched the link B of cycle " + std::to_string(event.cycle) + " late");
    if (regs_.outstanding_high) --regs_.outstanding_high;
    const int id = static_cast<int>(event.id & 3);
    MirrorWrite* write = find(index);
    if (!write) continue;
    if (owed_[id] > 0) {
      if (owed_writes_[id].empty() || owed_writes_[id].front() != index)
        fail(cycle, "owed link B of ID " + std::to_string(id) + " does not answer the oldest failed write");
      if (!owed_writes_[id].empty()) owed_writes_[id].pop_front();
      --owed_[id];
      if (regs_.owed) --regs_.owed;
      ++stats_.link_b_dropped;
      continue;
    }
    if (link_wait_[id].empty() || link_wait_[id].front() != index) {
      fail(cycle, "link B of ID " + std::to_string(id) + " matches no waiting write");
      continue;
    }
    link_wait_[id].pop_front();
    write->link_match = cycle;
    matched[id] = true;
    ++stats_.link_b_matched;
    if (event.resp != Resp::okay && regs_.state == MirrorState::sync) link_err = true;
  }
}

void MirrorModel::fail_waiting(int id, uint64_t cycle, uint64_t& count) {
  while (!link_wait_[id].empty()) {
    MirrorWrite* write = find(link_wait_[id].front());
    link_wait_[id].pop_front();
    if (!write) continue;
    write->failed = true;
    write->fail_cycle = cycle;
    owed_writes_[id].push_back(write->index);
    ++owed_[id];
    ++regs_.owed;
    ++count;
    ++stats_.failed;
  }
}

Resp MirrorModel::predict_resp(const MirrorWrite& write, bool& missed) const {
  missed = false;
  const bool fabric_error = write.fabric_resp == Resp::slverr || write.fabric_resp == Resp::decerr;
  switch (write.treatment) {
    case Treatment::plain:
    case Treatment::pending:
      return write.fabric_resp;
    case Treatment::broken:
      missed = true;
      return fabric_error ? write.fabric_resp : Resp::slverr;
    case Treatment::mirrored:
      break;
  }
  const bool link_good = !write.failed && write.link_resp == Resp::okay;
  missed = !link_good || write.fabric_resp != Resp::okay;
  if (fabric_error) return write.fabric_resp;
  return link_good && write.fabric_resp == Resp::okay ? Resp::okay : Resp::slverr;
}

void MirrorModel::bridge_b(const BEvent& event, bool& missed) {
  const int id = static_cast<int>(event.id & 3);
  const uint64_t cycle = event.cycle;
  MirrorWrite* write = ring_[id].empty() ? nullptr : find(ring_[id].front());
  if (!write) {
    fail(cycle, "B to the bridge for ID " + std::to_string(event.id) + " with no write outstanding");
    return;
  }
  ring_[id].pop_front();
  ++stats_.bridge_b;
  write->bridge_b = cycle;
  write->bridge_resp = event.resp;
  last_bridge_b_[id] = cycle;
  if (event.id != write->awid)
    fail(cycle, "B to the bridge with ID " + std::to_string(event.id) + " for " + describe(*write));

  // complete only once the fabric B and, when mirrored, the link B or the failure are in
  if (write->fabric_b == kNoCycle || write->fabric_b >= cycle) {
    fail(cycle, "B to the bridge for " + describe(*write) + " before its fabric B");
  }
  if (write->mirrored()) {
    const bool linked = write->link_match != kNoCycle && write->link_match <= cycle;
    const bool failed = write->failed && write->fail_cycle <= cycle;
    if (!linked && !failed) fail(cycle, "B to the bridge for " + describe(*write) + " before its link B or a failure");
  }

  const Resp expected = predict_resp(*write, missed);
  if (event.resp != expected) {
    fail(cycle,
         "B " + std::string(resp_name(event.resp)) + " to the bridge for " + describe(*write) + ", expected " +
             resp_name(expected) + " (fabric " + resp_name(write->fabric_resp) +
             (write->mirrored() ? std::string(", link ") + (write->failed ? "failed" : resp_name(write->link_resp))
                                : std::string()) +
             ")");
  }
  write->missed = missed;
  if (missed) {
    if (write->treatment == Treatment::broken) {
      ++stats_.missed_kinds[0];
    } else if (write->failed) {
      ++stats_.missed_kinds[1];
    } else if (write->link_resp != Resp::okay) {
      ++stats_.missed_kinds[2];
    } else {
      ++stats_.missed_kinds[3];
    }
  }
  if (write->persistent) freed_.push_back(write->index);
}

void MirrorModel::check_bridge_b_due(uint64_t cycle, bool handshake) {
  if (handshake) return;
  for (int id = 0; id < kMirrorIds; ++id) {
    if (ring_[id].empty()) continue;
    const MirrorWrite* head = write(ring_[id].front());
    if (!head || head->fabric_b == kNoCycle) continue;
    uint64_t complete = head->fabric_b + 1;
    if (head->mirrored()) {
      const uint64_t link = head->failed ? head->fail_cycle : head->link_match;
      if (link == kNoCycle) continue;
      complete = std::max(complete, link);
    }
    const uint64_t ready = std::max(complete, last_bridge_b_[id] + 1);
    if (cycle >= ready + 2 && late_reported_ != head->index) {
      late_reported_ = head->index;
      fail(cycle, "B of " + describe(*head) + " complete in cycle " + std::to_string(complete) +
                      " still not given to the bridge");
    }
  }
}

// the write that leaves stage 2 in this cycle

void MirrorModel::leave(MirrorWrite& write, uint64_t cycle, MirrorState after_break) {
  write.stage2 = std::max(write.bridge_aw + 2, any_left_ ? last_leave_cycle_ + 1 : uint64_t{0});
  if (cycle < write.stage2)
    fail(cycle, describe(write) + " left the check before stage 2 (earliest " + std::to_string(write.stage2) + ")");
  write.leave = cycle;
  next_stage2_ = write.index + 1;
  any_left_ = true;
  if (strict_) {
    for (const MemWEvent& beat : write.beats) {
      if (beat.cycle < cycle)
        fail(beat.cycle, "bridge W beat of " + describe(write) + " taken before its AW left the check");
    }
  }
  last_leave_cycle_ = cycle;

  if (!write.persistent || after_break == MirrorState::off) {
    write.treatment = Treatment::plain;
    ++stats_.plain;
  } else if (after_break == MirrorState::sync) {
    write.treatment = Treatment::mirrored;
    ++stats_.mirrored;
  } else {
    write.treatment = Treatment::broken;
    ++stats_.broken;
  }
  write.base = regs_.base;

  if (write.mirrored()) {
    for (const MirrorWrite* other : overlaps(write, cycle)) {
      fail(cycle,
           describe(write) + " left the check mirrored while " + describe(*other) + " to its block was outstanding");
    }
  }

  ring_[write.id].push_back(write.index);
  if (ring_[write.id].size() > kMirrorRingSlots)
    fail(cycle, "more than 128 writes of ID " + std::to_string(write.id) + " outstanding");
  if (write.persistent) {
    table_[write.block()].push_back(write.index);
    ++table_count_;
    if (table_count_ > kMirrorEntries) fail(cycle, "more than 256 persistent writes outstanding");
  }
  if (write.mirrored()) {
    link_wait_[write.id].push_back(write.index);
    ++regs_.outstanding_low;
    ++regs_.outstanding_high;
  }
}

std::vector<const MirrorWrite*> MirrorModel::overlaps(const MirrorWrite& write, uint64_t cycle) const {
  std::vector<const MirrorWrite*> found;
  auto entries = table_.find(write.block());
  if (entries == table_.end()) return found;
  for (uint64_t index : entries->second) {
    const MirrorWrite* other = this->write(index);
    if (!other || other->id == write.id) continue;
    if (other->leave == kNoCycle || other->leave + 1 > write.stage2) continue;
    if (other->bridge_b != kNoCycle && other->bridge_b < cycle) continue;
    found.push_back(other);
  }
  return found;
}

// a write in stage 2 that did not leave in this cycle

void MirrorModel::stage2_hold(uint64_t cycle, MirrorState after_break, uint64_t table_at_start,
                              const std::array<size_t, kMirrorIds>& ring_at_start) {
  MirrorWrite* write = find(next_stage2_);
  if (!write || write->leave != kNoCycle) return;
  const uint64_t stage2 = std::max(write->bridge_aw + 2, any_left_ ? last_leave_cycle_ + 1 : uint64_t{0});
  if (cycle < stage2) return;
  if (!strict_) return;

  const bool would_mirror = write->persistent && after_break == MirrorState::sync;
  write->stage2 = stage2;
  const bool overlap = would_mirror && !overlaps(*write, cycle).empty();
  const bool table_full = write->persistent && table_at_start >= kMirrorEntries;
  const bool ring_full = ring_at_start[write->id] >= kMirrorRingSlots;
  if (overlap) {
    regs_.held_high = saturating_add(regs_.held_high);
    if (!table_full && !ring_full) regs_.held_low = saturating_add(regs_.held_low);
    ++stats_.held_cycles;
    return;
  }
  if (!table_full && !ring_full && held_reported_ != write->index) {
    held_reported_ = write->index;
    fail(cycle, describe(*write) + " held in stage 2 without an overlap, a full table or a full ring");
  }
}

// firmware access completed in this cycle

void MirrorModel::apb(const ApbEvent& event, MirrorState& next, uint32_t& cleared, bool& en_cleared) {
  ++stats_.apb;
  const uint64_t cycle = event.cycle;
  const uint16_t addr = event.addr;
  const bool known = (addr & 3) == 0 && addr <= mirror_reg::kHeld;
  std::string what = std::string(event.write ? "write " : "read ") + hex(addr);

  if (!event.write) {
    bool expect_error = !known;
    if (event.slverr != expect_error) {
      fail(cycle, "APB " + what + (event.slverr ? " got PSLVERR" : " got no PSLVERR"));
      return;
    }
    if (!known) return;
    uint32_t low = 0;
    uint32_t high = 0;
    read_range(during_prev_, addr, low, high);
    if (addr == mirror_reg::kState) {
      // count fields as ranges, the rest exact
      const uint32_t fixed_mask = 0x7;
      const uint32_t outstanding = (event.rdata >> mirror_reg::kOutstandingShift) & mirror_reg::kCountMask;
      const uint32_t owed = (event.rdata >> mirror_reg::kOwedShift) & mirror_reg::kCountMask;
      const bool fixed_ok = (event.rdata & fixed_mask) == (low & fixed_mask);
      const bool spare_ok = (event.rdata & ~(fixed_mask | (mirror_reg::kCountMask << mirror_reg::kOutstandingShift) |
                                             (mirror_reg::kCountMask << mirror_reg::kOwedShift))) == 0;
      const uint32_t out_low = (low >> mirror_reg::kOutstandingShift) & mirror_reg::kCountMask;
      const uint32_t out_high = (high >> mirror_reg::kOutstandingShift) & mirror_reg::kCountMask;
      const uint32_t owed_low = (low >> mirror_reg::kOwedShift) & mirror_reg::kCountMask;
      const uint32_t owed_high = (high >> mirror_reg::kOwedShift) & mirror_reg::kCountMask;
      if (!fixed_ok || !spare_ok || outstanding < out_low || outstanding > out_high || owed < owed_low ||
          owed > owed_high) {
        fail(cycle, "MIRROR_STATE read " + hex(event.rdata) + ", expected state " + std::to_string(low & 3) +
                        ", link up " + std::to_string((low >> 2) & 1) + ", outstanding " + std::to_string(out_low) +
                        (out_high != out_low ? "-" + std::to_string(out_high) : "") + ", owed " +
                        std::to_string(owed_low) + (owed_high != owed_low ? "-" + std::to_string(owed_high) : ""));
      }
      return;
    }
    if (addr == mirror_reg::kHeld && !strict_) return;
    if (event.rdata < low || event.rdata > high) {
      fail(cycle, "APB " + what + " returned " + hex(event.rdata) + ", expected " + hex(low) +
                      (high != low ? " to " + hex(high) : ""));
    }
    return;
  }

  // writes: conditions of the access cycle. A link burst whose B was handshaken in the cycle before counts as
  // outstanding under one reading of the specification and not under the other, so either outcome is taken.
  const MirrorRegs& now = during_;
  const bool link_up = level_at(link_levels_, cycle - 1, link_initial_);
  const uint32_t data = event.wdata;
  bool refuse[2] = {!known || event.strb != 0xF, !known || event.strb != 0xF};
  for (int reading = 0; reading < 2; ++reading) {
    const bool busy = (reading ? now.outstanding_high : now.outstanding_low) != 0;
    if (refuse[reading]) continue;
    switch (addr) {
      case mirror_reg::kCtrl:
        if ((data & mirror_reg::kEn) && now.state == MirrorState::off) refuse[reading] = !link_up || busy;
        break;
      case mirror_reg::kCmd:
        if (data & mirror_reg::kResume) refuse[reading] = now.state != MirrorState::broken || !link_up || busy;
        break;
      case mirror_reg::kBase:
      case mirror_reg::kTimeout:
        refuse[reading] = now.state != MirrorState::off || busy;
        break;
      default:
        break;
    }
  }
  if (event.slverr != refuse[0] && event.slverr != refuse[1]) {
    fail(cycle, "APB " + what + " of " + hex(data) + (event.slverr ? " got PSLVERR" : " got no PSLVERR") +
                    " in state " + state_name(now.state) + (link_up ? ", link up, " : ", link down, ") +
                    std::to_string(now.outstanding_low) + " link bursts outstanding");
  }
  if (event.slverr) {
    ++stats_.refused;
    return;
  }
  switch (addr) {
    case mirror_reg::kCtrl:
      if (!(data & mirror_reg::kEn)) {
        next = MirrorState::off;
        en_cleared = true;
      } else if (now.state == MirrorState::off) {
        next = MirrorState::sync;
      }
      break;
    case mirror_reg::kCmd:
      if (data & mirror_reg::kResume) next = MirrorState::sync;
      break;
    case mirror_reg::kStatus:
      cleared |= data & mirror_reg::kStatusMask;
      break;
    case mirror_reg::kIrqEnable:
      regs_.irq_enable = data & mirror_reg::kStatusMask;
      break;
    case mirror_reg::kBase:
      regs_.base = data & mirror_reg::kBaseMask;
      break;
    case mirror_reg::kTimeout:
      regs_.timeout = data & mirror_reg::kTimeoutMask;
      break;
    default:
      break;
  }
}

void MirrorModel::read_range(const MirrorRegs& view, uint16_t addr, uint32_t& low, uint32_t& high) const {
  switch (addr) {
    case mirror_reg::kId:
      low = mirror_reg::kBlockId;
      break;
    case mirror_reg::kCtrl:
      low = view.state == MirrorState::off ? 0 : mirror_reg::kEn;
      break;
    case mirror_reg::kStatus:
      low = view.status;
      break;
    case mirror_reg::kIrqEnable:
      low = view.irq_enable;
      break;
    case mirror_reg::kState:
      low = uint32_t(view.state) | uint32_t(view.link_up) << mirror_reg::kLinkUpShift |
            (std::min<uint32_t>(view.outstanding_low, mirror_reg::kCountMask) << mirror_reg::kOutstandingShift) |
            (std::min<uint32_t>(view.owed_low, mirror_reg::kCountMask) << mirror_reg::kOwedShift);
      high = uint32_t(view.state) | uint32_t(view.link_up) << mirror_reg::kLinkUpShift |
             (std::min<uint32_t>(view.outstanding_high, mirror_reg::kCountMask) << mirror_reg::kOutstandingShift) |
             (std::min<uint32_t>(view.owed, mirror_reg::kCountMask) << mirror_reg::kOwedShift);
      return;
    case mirror_reg::kBase:
      low = view.base;
      break;
    case mirror_reg::kTimeout:
      low = view.timeout;
      break;
    case mirror_reg::kMissed:
      low = view.missed;
      break;
    case mirror_reg::kHeld:
      low = view.held_low;
      high = view.held_high;
      return;
    default:
      low = 0;
      break;
  }
  high = low;
}

// images

void MirrorModel::note_locals() {
  while (true) {
    MirrorWrite* write = find(next_local_);
    if (!write || write->leave == kNoCycle || write->beats.size() != size_t(write->len) + 1) return;
    ++next_local_;
    if (!write->persistent) continue;
    for (const MemWEvent& beat : write->beats) {
      const uint64_t beat_index = &beat - write->beats.data();
      const uint64_t line = ((write->addr & kMirrorLocalMask) & ~uint64_t{63}) / kMemBeatBytes + beat_index;
      LineWriters& writers = local_last_[line];
      for (int lane = 0; lane < kMemBeatBytes; ++lane) {
        if ((beat.strb >> lane) & 1) writers[lane] = write->index + 1;
      }
    }
  }
}

void MirrorModel::note_partner(MirrorWrite& write) {
  LinkRecord record;
  record.epoch = epoch_;
  record.serial = write.link_serial;
  record.w_cycle = write.link_last_w;
  record.b_cycle = write.link_b;
  record.resp = write.link_resp;
  write.link_record = link_records_.size();
  link_records_.push_back(record);
  for (size_t beat = 0; beat < write.beats.size(); ++beat) {
    const MemWEvent& source = write.beats[beat];
    const uint64_t first = ((write.addr & kMirrorLocalMask) & ~uint64_t{63}) + kMemBeatBytes * beat;
    for (int lane = 0; lane < kMemBeatBytes; ++lane) {
      if (!((source.strb >> lane) & 1)) continue;
      partner_[first + lane].chain.push_back({write.link_record, source.data[lane]});
    }
  }
}

void MirrorModel::check_partner(const PersistImage& partner, uint64_t cycle) {
  for (auto& entry : partner_) {
    ByteHistory& history = entry.second;
    size_t landed = history.chain.size();
    for (size_t index = history.chain.size(); index-- > 0;) {
      const LinkRecord& record = link_records_[history.chain[index].record];
      if (record.b_cycle != kNoCycle && record.b_cycle <= cycle && record.resp == Resp::okay) {
        landed = index;
        break;
      }
    }
    if (landed != history.chain.size()) {
      history.base_present = true;
      history.base_value = history.chain[landed].value;
      history.base_record = history.chain[landed].record;
      history.chain.erase(history.chain.begin(), history.chain.begin() + static_cast<long>(landed) + 1);
    }

    uint8_t value = 0;
    uint64_t writer = 0;
    const bool present = partner.read(entry.first, &value, &writer);
    bool allowed = present ? (history.base_present && value == history.base_value) : !history.base_present;
    for (const ChainEntry& later : history.chain) {
      const LinkRecord& record = link_records_[later.record];
      if (record.w_cycle <= cycle && present && value == later.value) allowed = true;
    }
    if (!allowed) {
      fail(cycle, "partner byte " + hex(entry.first) + (present ? " is " + hex(value) : std::string(" is absent")) +
                      ", expected " + (history.base_present ? hex(history.base_value) : std::string("absent")) +
                      (history.chain.empty() ? std::string() : " or a later link write"));
      return;
    }
  }
}

void MirrorModel::on_snapshot(const SnapshotEvent& event) {
  catch_up(event.cycle, true);
  if (event.partner) check_partner(*event.partner, event.cycle);
}

void MirrorModel::check_images(const PersistImage& local, const PersistImage& partner, uint64_t cycle) {
  catch_up(cycle + 1, true);
  ++stats_.images_checked;
  check_partner(partner, cycle);
  for (const auto& entry : local_last_) {
    for (int lane = 0; lane < kMemBeatBytes; ++lane) {
      const uint64_t index = entry.second[lane];
      if (!index) continue;
      const MirrorWrite* last = write(index - 1);
      if (!last || !last->both_okay() || last->bridge_b == kNoCycle) continue;
      const uint64_t addr = entry.first * kMemBeatBytes + lane;
      uint8_t expected = 0;
      if (!byte_of(*last, addr, expected)) continue;
      uint8_t local_value = 0;
      uint8_t partner_value = 0;
      const bool local_present = local.read(addr, &local_value, nullptr);
      const bool partner_present = partner.read(addr, &partner_value, nullptr);
      ++stats_.bytes_compared;
      if (!local_present || !partner_present || local_value != expected || partner_value != expected) {
        fail(cycle, "copies differ at " + hex(addr) + ": local " +
                        (local_present ? hex(local_value) : std::string("absent")) + ", partner " +
                        (partner_present ? hex(partner_value) : std::string("absent")) + ", last " + describe(*last) +
                        " wrote " + hex(expected));
        return;
      }
    }
  }
}

// end of test

void MirrorModel::on_end(uint64_t cycle) {
  if (in_reset_) return;
  while (stepped_ < cycle) step(++stepped_);
  for (const MirrorWrite& write : writes_) {
    if (write.bridge_b == kNoCycle) {
      fail(cycle, describe(write) + " never answered to the bridge");
      break;
    }
    if (write.leave == kNoCycle) {
      fail(cycle, describe(write) + " never reached the fabric");
      break;
    }
    if (write.mirrored() && write.link_aw == kNoCycle) {
      fail(cycle, describe(write) + " never sent on the link");
      break;
    }
  }
  for (int id = 0; id < kMirrorIds; ++id) {
    if (!link_unanswered_[id].empty())
      fail(cycle, std::to_string(link_unanswered_[id].size()) + " link bursts of ID " + std::to_string(id) +
                      " never answered");
    if (owed_[id]) fail(cycle, "ID " + std::to_string(id) + " still owes " + std::to_string(owed_[id]) + " link B");
  }
  if (table_count_) fail(cycle, std::to_string(table_count_) + " overlap table entries still valid");
  if (!reads_.empty() || !read_data_.empty()) fail(cycle, "reads still in flight through the engine");
  if (!early_fabric_w_.empty() || !early_link_w_.empty() || !early_bridge_w_.empty())
    fail(cycle, "W beats left without a write");
}

}  // namespace model
}  // namespace gdv
