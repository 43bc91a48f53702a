#include "gdv_link.h"

#include <algorithm>
#include <cstdio>

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

void LinkController::fail(const std::string& what) {
  if (error_.empty()) error_ = "link: " + what;
}

void LinkController::reset() {
  aw_queue_.clear();
  w_queue_.clear();
  b_wait_.clear();
  serial_ = 0;
  w_beats_ = 0;
  cut_ = 0;
  link_up_ = link_seen_ = true;
  aw_ready_ = w_ready_ = b_valid_ = false;
  b_id_ = 0;
  hang_from_.fill(~uint64_t{0});
  hang_all_from_ = ~uint64_t{0};
}

bool LinkController::idle() const {
  if (!aw_queue_.empty() || !w_queue_.empty()) return false;
  for (const auto& entry : b_wait_) {
    if (!entry.second.empty()) return false;
  }
  return true;
}

size_t LinkController::bursts_waiting_for_b() const {
  size_t count = 0;
  for (const auto& entry : b_wait_) count += entry.second.size();
  return count;
}

size_t LinkController::bursts_waiting_for_b(uint32_t id) const {
  auto found = b_wait_.find(id);
  return found == b_wait_.end() ? 0 : found->second.size();
}

void LinkController::hang(int id, uint64_t from_cycle) {
  if (id < 0)
    hang_all_from_ = from_cycle;
  else
    hang_from_[id % kLinkIds] = from_cycle;
}

void LinkController::release(int id) {
  if (id < 0) {
    hang_all_from_ = ~uint64_t{0};
    hang_from_.fill(~uint64_t{0});
  } else {
    hang_from_[id % kLinkIds] = ~uint64_t{0};
  }
}

bool LinkController::hung(int id, uint64_t cycle) const {
  return cycle >= hang_all_from_ || cycle >= hang_from_[id % kLinkIds];
}

void LinkController::set_due(Burst& burst) {
  MemWrite& write = burst.write;
  if (burst.cut) {
    write.resp = Resp::slverr;
    write.b_due = std::max(write.last_cycle, burst.cut_cycle) + random_.range(cut_latency_min, cut_latency_max);
    return;
  }
  write.b_due = write.last_cycle + random_.range(b_latency_min, b_latency_max);
  write.resp = random_.chance(b_error) || (fail_b && fail_b(write)) ? Resp::slverr : Resp::okay;
}

// every burst not answered yet is cut, except a B already on the wire
void LinkController::cut_all(uint64_t cycle) {
  for (auto& entry : b_wait_) {
    auto& queue = entry.second;
    for (size_t index = 0; index < queue.size(); ++index) {
      Burst& burst = queue[index];
      if (burst.cut || (b_valid_ && index == 0 && entry.first == b_id_)) continue;
      burst.cut = true;
      burst.cut_cycle = cycle;
      ++cut_;
      if (burst.write.last_cycle != 0) set_due(burst);
    }
  }
}

void LinkController::drive(MemResponsePins& pins, uint64_t cycle) {
  if (link_seen_ && !link_up_) cut_all(cycle);
  link_seen_ = link_up_;

  aw_ready_ = random_.chance(aw_ready);
  w_ready_ = random_.chance(w_ready);

  // oldest due B over the IDs, each ID in order
  if (!b_valid_) {
    uint64_t best_due = ~uint64_t{0};
    for (const auto& entry : b_wait_) {
      if (entry.second.empty()) continue;
      const Burst& head = entry.second.front();
      if (head.write.last_cycle == 0 || head.write.b_due > cycle) continue;
      if (hung(static_cast<int>(entry.first), cycle) || (hold_b && hold_b(head.write))) continue;
      if (head.write.b_due < best_due) {
        best_due = head.write.b_due;
        b_id_ = entry.first;
        b_valid_ = true;
      }
    }
  }

  pins.aw_ready = aw_ready_;
  pins.w_ready = w_ready_;
  pins.b_valid = b_valid_;
  pins.b_id = 0;
  pins.b_resp = 0;
  if (b_valid_) {
    pins.b_id = b_id_;
    pins.b_resp = static_cast<uint8_t>(b_wait_[b_id_].front().write.resp);
  }
}

void LinkController::observe(const MemRequestPins& pins, uint64_t cycle) {
  if (pins.aw_valid && aw_ready_) {
    Burst burst;
    MemWrite& write = burst.write;
    write.serial = serial_++;
    write.id = pins.aw_id;
    write.addr = pins.aw_addr;
    write.len = pins.aw_len;
    write.persistent = pins.aw_user;
    write.aw_cycle = cycle;
    if (!link_up_) {
      burst.cut = true;
      burst.cut_cycle = cycle;
      ++cut_;
    }
    const std::string where = " of burst " + std::to_string(write.serial) + " to " + hex(write.addr);
    if (pins.aw_burst != 1) fail("AWBURST " + std::to_string(pins.aw_burst) + where + " is not INCR");
    if (pins.aw_size != 6) fail("AWSIZE " + std::to_string(pins.aw_size) + where + " is not the full 64 bytes");
    if (!pins.aw_user) fail("AWUSER" + where + " is not persistent");
    if ((pins.aw_addr >> 12) != ((pins.aw_addr + 64ull * pins.aw_len) >> 12)) fail("burst" + where + " crosses 4 KiB");
    if (expected_base >= 0 && static_cast<int64_t>(pins.aw_addr >> kLinkBaseShift) != expected_base)
      fail("address bits 63:52" + where + " are " + hex(pins.aw_addr >> kLinkBaseShift) + ", MIRROR_BASE is " +
           hex(static_cast<uint64_t>(expected_base)));
    aw_queue_.emplace_back(write.id, write.serial);
    b_wait_[write.id].push_back(burst);
  }
  if (pins.w_valid && w_ready_) {
    w_queue_.push_back({pins.w_data, pins.w_strb, pins.w_last});
    ++w_beats_;
  }

  // pair data with addresses in order
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    auto& queue = b_wait_[aw_queue_.front().first];
    auto found = std::find_if(queue.begin(), queue.end(),
                              [&](const Burst& entry) { return entry.write.serial == aw_queue_.front().second; });
    if (found == queue.end()) {
      fail("lost track of burst " + std::to_string(aw_queue_.front().second));
      aw_queue_.pop_front();
      continue;
    }
    Burst& burst = *found;
    MemWrite& write = burst.write;
    const WBeat beat = w_queue_.front();
    w_queue_.pop_front();
    const uint64_t beat_addr = (write.addr & ~uint64_t{63}) + 64ull * write.beats;
    for (int lane = 0; lane < kMemBeatBytes; ++lane) {
      if ((beat.strb >> lane) & 1) write.bytes.emplace_back(beat_addr + lane, beat.data[lane]);
    }
    const bool final_beat = write.beats == write.len;
    ++write.beats;
    if (beat.last != final_beat) {
      fail("WLAST " + std::to_string(beat.last) + " on beat " + std::to_string(write.beats) + " of a " +
           std::to_string(write.len + 1) + "-beat burst to " + hex(write.addr));
    }
    if (final_beat || beat.last) {
      write.last_cycle = cycle;
      set_due(burst);
      if (on_write) on_write(write);
      aw_queue_.pop_front();
    }
  }

  // B: the partner has protected an OKAY burst
  if (b_valid_ && pins.b_ready) {
    std::deque<Burst>& queue = b_wait_[b_id_];
    MemWrite write = queue.front().write;
    queue.pop_front();
    write.b_cycle = cycle;
    if (write.persistent && write.resp == Resp::okay) {
      for (const auto& byte : write.bytes) image_.write(byte.first & kLinkLocalMask, byte.second, write.serial);
    }
    b_valid_ = false;
    if (on_b) on_b(write);
  }
}

}  // namespace gdv
