#include "gdv_scoreboard_mirror.h"

#include <cstdio>

namespace gdv {

namespace {

constexpr uint64_t kLocalMask = (uint64_t{1} << 52) - 1;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

void MirrorScoreboard::fail(uint64_t cycle, const std::string& what) {
  if (error_.empty()) error_ = "mirror scoreboard, cycle " + std::to_string(cycle) + ": " + what;
}

std::string MirrorScoreboard::name(size_t index) const {
  const Write& write = writes_[index];
  return "bridge write " + std::to_string(index) + " (ID " + std::to_string(write.id) + ", " + hex(write.addr) + ")";
}

bool MirrorScoreboard::value_at(const Write& write, uint64_t addr, uint8_t& value) const {
  const uint64_t first = write.addr & ~uint64_t{63};
  if (addr < first || (addr - first) / kMemBeatBytes >= write.beats.size()) return false;
  const MemWEvent& beat = write.beats[(addr - first) / kMemBeatBytes];
  const int lane = static_cast<int>(addr % kMemBeatBytes);
  if (!((beat.strb >> lane) & 1)) return false;
  value = beat.data[lane];
  return true;
}

model::Treatment MirrorScoreboard::treatment(size_t index) const {
  const model::MirrorWrite* seen = model_.write(writes_[index].model_index);
  return seen ? seen->treatment : model::Treatment::pending;
}

void MirrorScoreboard::on_reset(const ResetEvent& event) {
  if (!event.asserted) return;
  writes_.clear();
  next_bridge_w_ = 0;
  for (int id = 0; id < kIds; ++id) {
    to_fabric_[id].clear();
    fabric_b_[id].clear();
    to_link_[id].clear();
    link_b_[id].clear();
    bridge_b_[id].clear();
  }
  fabric_w_.clear();
  link_w_.clear();
  early_fabric_w_.clear();
  early_link_w_.clear();
  last_persistent_.clear();
  last_linked_.clear();
}

// bridge side

void MirrorScoreboard::on_bmem_aw(const AddrEvent& event) {
  Write write;
  write.model_index = model_.writes_seen() - 1;
  const model::MirrorWrite* seen = model_.write(write.model_index);
  if (!seen || seen->bridge_aw != event.cycle || seen->awid != event.id || seen->addr != event.addr)
    fail(event.cycle, "the engine's model has not seen the bridge AW to " + hex(event.addr));
  write.id = event.id;
  write.addr = event.addr;
  write.len = event.len;
  write.persistent = event.user & 1;
  const size_t index = writes_.size();
  writes_.push_back(write);
  const int id = static_cast<int>(event.id & 3);
  to_fabric_[id].push_back(index);
  bridge_b_[id].push_back(index);
  if (write.persistent) to_link_[id].push_back(index);
}

void MirrorScoreboard::on_bmem_w(const MemWEvent& event) {
  if (next_bridge_w_ >= writes_.size()) {
    fail(event.cycle, "bridge W beat with no write");
    return;
  }
  Write& write = writes_[next_bridge_w_];
  write.beats.push_back(event);
  if (write.beats.size() <= size_t(write.len)) return;
  if (write.persistent) {
    const uint64_t first = (write.addr & kLocalMask) & ~uint64_t{63};
    for (size_t beat = 0; beat < write.beats.size(); ++beat) {
      for (int lane = 0; lane < kMemBeatBytes; ++lane) {
        if ((write.beats[beat].strb >> lane) & 1)
          last_persistent_[first + kMemBeatBytes * beat + lane] = next_bridge_w_;
      }
    }
  }
  ++next_bridge_w_;
}

void MirrorScoreboard::on_bmem_b(const BEvent& event) {
  const int id = static_cast<int>(event.id & 3);
  if (bridge_b_[id].empty()) {
    fail(event.cycle, "B to the bridge for ID " + std::to_string(event.id) + " with no write outstanding");
    return;
  }
  const size_t index = bridge_b_[id].front();
  bridge_b_[id].pop_front();
  Write& write = writes_[index];
  write.bridge_b = event.cycle;
  write.bridge_resp = event.resp;
  if (event.resp != Resp::okay) return;

  // OKAY only after the fabric and, for a copied write, the partner have both answered OKAY
  if (write.fabric_b == kNone || write.fabric_b >= event.cycle || write.fabric_resp != Resp::okay)
    fail(event.cycle, "OKAY to the bridge for " + name(index) + " without an earlier OKAY from the fabric");
  if (write.linked && (write.link_b == kNone || write.link_b >= event.cycle || write.link_resp != Resp::okay))
    fail(event.cycle, "OKAY to the bridge for " + name(index) + " without an earlier OKAY from the partner");
}

// fabric side: every write of each ID in the order the bridge gave them

void MirrorScoreboard::on_mem_aw(const AddrEvent& event) {
  const int id = static_cast<int>(event.id & 3);
  if (to_fabric_[id].empty()) {
    fail(event.cycle, "fabric AW to " + hex(event.addr) + " for no write of ID " + std::to_string(event.id));
    return;
  }
  const size_t index = to_fabric_[id].front();
  to_fabric_[id].pop_front();
  Write& write = writes_[index];
  if (event.addr != write.addr || event.len != write.len || event.id != write.id ||
      (event.user & 1) != write.persistent)
    fail(event.cycle, "fabric AW " + hex(event.addr) + " out of order, the next of its ID is " + name(index));
  write.on_fabric = true;
  fabric_b_[id].push_back(index);
  fabric_w_.push_back(index);
  while (!early_fabric_w_.empty() && !fabric_w_.empty()) {
    const MemWEvent beat = early_fabric_w_.front();
    early_fabric_w_.pop_front();
    on_mem_w(beat);
  }
}

void MirrorScoreboard::check_beat(size_t index, int beat, const MemWEvent& event, const char* side) {
  const Write& write = writes_[index];
  if (beat >= static_cast<int>(write.beats.size())) {
    fail(event.cycle,
         std::string(side) + " W beat " + std::to_string(beat) + " of " + name(index) + " before the bridge gave it");
    return;
  }
  if (write.beats[beat].data != event.data || write.beats[beat].strb != event.strb)
    fail(event.cycle, std::string(side) + " W beat " + std::to_string(beat) + " of " + name(index) + " differs");
  if (event.last != (beat == write.len)) fail(event.cycle, std::string(side) + " WLAST misplaced in " + name(index));
}

void MirrorScoreboard::on_mem_w(const MemWEvent& event) {
  if (fabric_w_.empty()) {
    early_fabric_w_.push_back(event);
    return;
  }
  const size_t index = fabric_w_.front();
  Write& write = writes_[index];
  check_beat(index, write.fabric_beats++, event, "fabric");
  if (write.fabric_beats > write.len) fabric_w_.pop_front();
}

void MirrorScoreboard::on_mem_b(const BEvent& event) {
  const int id = static_cast<int>(event.id & 3);
  if (fabric_b_[id].empty()) {
    fail(event.cycle, "fabric B of ID " + std::to_string(event.id) + " for no write");
    return;
  }
  Write& write = writes_[fabric_b_[id].front()];
  fabric_b_[id].pop_front();
  write.fabric_b = event.cycle;
  write.fabric_resp = event.resp;
}

// link side: each ID's mirrored writes, in order

void MirrorScoreboard::on_link_aw(const AddrEvent& event) {
  const int id = static_cast<int>(event.id & 3);
  while (!to_link_[id].empty()) {
    const model::Treatment next = treatment(to_link_[id].front());
    if (next == model::Treatment::mirrored || next == model::Treatment::pending) break;
    to_link_[id].pop_front();
  }
  if (to_link_[id].empty() || treatment(to_link_[id].front()) != model::Treatment::mirrored) {
    fail(event.cycle, "link AW to " + hex(event.addr) + " with no mirrored write of ID " + std::to_string(event.id) +
                          " waiting for it");
    return;
  }
  const size_t index = to_link_[id].front();
  to_link_[id].pop_front();
  Write& write = writes_[index];
  if ((event.addr & kLocalMask) != write.addr || event.len != write.len || event.id != write.id)
    fail(event.cycle, "link AW (ID " + std::to_string(event.id) + ", " + hex(event.addr) + ", len " +
                          std::to_string(event.len) + ") differs from " + name(index) +
                          ", the next mirrored write of its ID");
  if (!(event.user & 1)) fail(event.cycle, "link AW of " + name(index) + " not marked persistent");
  if (write.bridge_b != kNone && write.bridge_resp == Resp::okay)
    fail(event.cycle, "link copy of " + name(index) + " sent after its OKAY to the bridge");
  write.linked = true;
  ++copied_;
  link_b_[id].push_back(index);
  link_w_.push_back(index);
  while (!early_link_w_.empty() && !link_w_.empty()) {
    const MemWEvent beat = early_link_w_.front();
    early_link_w_.pop_front();
    on_link_w(beat);
  }
}

void MirrorScoreboard::on_link_w(const MemWEvent& event) {
  if (link_w_.empty()) {
    early_link_w_.push_back(event);
    return;
  }
  const size_t index = link_w_.front();
  Write& write = writes_[index];
  check_beat(index, write.link_beats++, event, "link");
  if (write.link_beats <= write.len) return;
  link_w_.pop_front();
  const uint64_t first = (write.addr & kLocalMask) & ~uint64_t{63};
  for (size_t beat = 0; beat < write.beats.size(); ++beat) {
    for (int lane = 0; lane < kMemBeatBytes; ++lane) {
      if ((write.beats[beat].strb >> lane) & 1) last_linked_[first + kMemBeatBytes * beat + lane] = index;
    }
  }
}

void MirrorScoreboard::on_link_b(const BEvent& event) {
  const int id = static_cast<int>(event.id & 3);
  if (link_b_[id].empty()) {
    fail(event.cycle, "link B of ID " + std::to_string(event.id) + " for no link burst");
    return;
  }
  Write& write = writes_[link_b_[id].front()];
  link_b_[id].pop_front();
  write.link_b = event.cycle;
  write.link_resp = event.resp;
}

// a byte whose last link copy was answered OKAY to the bridge holds that copy at the partner
void MirrorScoreboard::on_snapshot(const SnapshotEvent& event) {
  if (!event.partner) return;
  for (const auto& entry : last_linked_) {
    const Write& write = writes_[entry.second];
    if (write.bridge_b == kNone || write.bridge_b > event.cycle || write.bridge_resp != Resp::okay) continue;
    uint8_t expected = 0;
    uint8_t seen = 0;
    if (!value_at(write, entry.first, expected)) continue;
    ++snapshot_bytes_;
    if (!event.partner->read(entry.first, &seen, nullptr) || seen != expected) {
      fail(event.cycle, "partner snapshot lacks byte " + hex(entry.first) + " of " + name(entry.second) +
                            " answered OKAY to the bridge");
      return;
    }
  }
}

void MirrorScoreboard::on_end(uint64_t cycle) {
  for (size_t index = 0; index < writes_.size(); ++index) {
    const Write& write = writes_[index];
    if (!write.on_fabric || write.fabric_beats <= write.len || write.fabric_b == kNone) {
      fail(cycle, name(index) + " lost on the fabric side");
      return;
    }
    if (!write.linked && treatment(index) == model::Treatment::mirrored) {
      fail(cycle, name(index) + " mirrored but never sent on the link");
      return;
    }
    if (write.linked && (write.link_beats <= write.len || write.link_b == kNone)) {
      fail(cycle, name(index) + " lost on the link side");
      return;
    }
    if (write.bridge_b == kNone) {
      fail(cycle, name(index) + " never answered to the bridge");
      return;
    }
    if (write.linked && write.bridge_resp == Resp::okay) ++okay_copied_;
  }
  for (int id = 0; id < kIds; ++id) {
    if (!fabric_b_[id].empty() || !link_b_[id].empty() || !bridge_b_[id].empty())
      fail(cycle, "responses of ID " + std::to_string(id) + " still due at the end");
  }
  if (!early_fabric_w_.empty() || !early_link_w_.empty()) fail(cycle, "W beats with no write at the end");

  // copies equal wherever the last persistent write was copied with both sides OKAY
  for (const auto& entry : last_persistent_) {
    const Write& write = writes_[entry.second];
    if (!write.linked || write.fabric_resp != Resp::okay || write.link_resp != Resp::okay) continue;
    uint8_t expected = 0;
    if (!value_at(write, entry.first, expected)) continue;
    uint8_t local = 0;
    uint8_t partner = 0;
    const bool in_local = local_.read(entry.first, &local, nullptr);
    const bool in_partner = partner_.read(entry.first, &partner, nullptr);
    ++bytes_compared_;
    if (!in_local || !in_partner || local != expected || partner != expected) {
      fail(cycle, "copies of byte " + hex(entry.first) + " differ: local " +
                      (in_local ? hex(local) : std::string("absent")) + ", partner " +
                      (in_partner ? hex(partner) : std::string("absent")) + ", last written by " + name(entry.second));
      return;
    }
  }
}

}  // namespace gdv
