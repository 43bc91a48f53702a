#include "gdv_fabric.h"

#include <cstdio>

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

void Fabric::fail(const std::string& what) {
  if (error_.empty()) error_ = "memory port: " + what;
}

void Fabric::reset() {
  memory_.clear();
  image_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  b_wait_.clear();
  r_wait_.clear();
  write_serial_ = 0;
  read_serial_ = 0;
  aw_ready_ = w_ready_ = ar_ready_ = b_valid_ = r_valid_ = r_bursting_ = false;
}

bool Fabric::idle() const {
  if (!aw_queue_.empty() || !w_queue_.empty()) return false;
  for (const auto& entry : b_wait_) {
    if (!entry.second.empty()) return false;
  }
  for (const auto& entry : r_wait_) {
    if (!entry.second.empty()) return false;
  }
  return true;
}

size_t Fabric::writes_waiting_for_b() const {
  size_t count = 0;
  for (const auto& entry : b_wait_) count += entry.second.size();
  return count;
}

bool Fabric::b_blocked(const MemWrite& write, uint64_t cycle) const {
  return write.b_due > cycle || (hold_b && hold_b(write));
}

void Fabric::drive(MemResponsePins& pins, uint64_t cycle) {
  aw_ready_ = random_.chance(aw_ready);
  w_ready_ = random_.chance(w_ready);
  ar_ready_ = random_.chance(ar_ready);

  // oldest due B over all IDs, each ID in order
  if (!b_valid_) {
    uint64_t best_due = ~uint64_t{0};
    for (const auto& entry : b_wait_) {
      if (entry.second.empty()) continue;
      const MemWrite& head = entry.second.front();
      if (head.last_cycle == 0 || b_blocked(head, cycle)) continue;
      if (head.b_due < best_due) {
        best_due = head.b_due;
        b_id_ = entry.first;
        b_valid_ = true;
      }
    }
  }

  // read data, out of order across IDs
  if (!r_valid_) {
    if (!(r_bursting_ && !interleave_reads)) {
      std::vector<uint32_t> ready;
      for (const auto& entry : r_wait_) {
        if (!entry.second.empty() && entry.second.front().due <= cycle) ready.push_back(entry.first);
      }
      if (!ready.empty()) {
        r_id_ = ready[random_.below(ready.size())];
        r_valid_ = true;
      }
    } else {
      r_valid_ = true;
    }
  }

  pins.aw_ready = aw_ready_;
  pins.w_ready = w_ready_;
  pins.ar_ready = ar_ready_;
  pins.b_valid = b_valid_;
  if (b_valid_) {
    pins.b_id = b_id_;
    pins.b_resp = static_cast<uint8_t>(b_wait_[b_id_].front().resp);
  }
  pins.r_valid = r_valid_;
  if (r_valid_) {
    const MemRead& read = r_wait_[r_id_].front();
    const uint64_t beat_addr = (read.addr & ~uint64_t{63}) + 64ull * read.sent;
    for (int lane = 0; lane < kMemBeatBytes; ++lane) pins.r_data[lane] = memory_.read(beat_addr + lane);
    pins.r_id = read.id;
    pins.r_resp = static_cast<uint8_t>(read.resp[read.sent]);
    pins.r_last = read.sent == read.len;
  }
}

void Fabric::observe(const MemRequestPins& pins, uint64_t cycle) {
  if (pins.aw_valid && aw_ready_) {
    MemWrite write;
    write.serial = write_serial_++;
    write.id = pins.aw_id;
    write.addr = pins.aw_addr;
    write.len = pins.aw_len;
    write.persistent = pins.aw_user;
    write.aw_cycle = cycle;
    if (pins.aw_burst != 1) fail("AWBURST " + std::to_string(pins.aw_burst) + " is not INCR");
    if (pins.aw_size != 6) fail("AWSIZE " + std::to_string(pins.aw_size) + " is not the full 64 bytes");
    if ((pins.aw_addr >> 12) != ((pins.aw_addr + 64ull * pins.aw_len) >> 12))
      fail("write at " + hex(pins.aw_addr) + " crosses 4 KiB");
    aw_queue_.push_back(write);
    b_wait_[write.id].push_back(write);
  }
  if (pins.w_valid && w_ready_) w_queue_.push_back({pins.w_data, pins.w_strb, pins.w_last});

  // pair data with addresses in order
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    MemWrite& write = aw_queue_.front();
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
           std::to_string(write.len + 1) + "-beat write to " + hex(write.addr));
    }
    if (final_beat || beat.last) {
      write.last_cycle = cycle;
      write.b_due = cycle + random_.range(b_latency_min, b_latency_max);
      write.resp = random_.chance(b_error) || (fail_b && fail_b(write)) ? Resp::slverr : Resp::okay;
      for (MemWrite& waiting : b_wait_[write.id]) {
        if (waiting.serial == write.serial) {
          waiting = write;
          break;
        }
      }
      if (on_write) on_write(write);
      aw_queue_.pop_front();
    }
  }

  // B: the data is stored, and protected when persistent and OKAY
  if (b_valid_ && pins.b_ready) {
    std::deque<MemWrite>& queue = b_wait_[b_id_];
    MemWrite write = queue.front();
    queue.pop_front();
    write.b_cycle = cycle;
    for (const auto& byte : write.bytes) {
      memory_.write(byte.first, byte.second);
      if (write.persistent && write.resp == Resp::okay) image_.write(byte.first, byte.second, write.serial);
    }
    b_valid_ = false;
    if (on_b) on_b(write);
  }

  if (pins.ar_valid && ar_ready_) {
    MemRead read;
    read.serial = read_serial_++;
    read.id = pins.ar_id;
    read.addr = pins.ar_addr;
    read.len = pins.ar_len;
    read.ar_cycle = cycle;
    read.due = cycle + random_.range(r_latency_min, r_latency_max);
    for (int beat = 0; beat <= read.len; ++beat) {
      read.resp.push_back(random_.chance(r_error) ? Resp::slverr : Resp::okay);
    }
    if (pins.ar_burst != 1) fail("ARBURST " + std::to_string(pins.ar_burst) + " is not INCR");
    if (pins.ar_size != 6) fail("ARSIZE " + std::to_string(pins.ar_size) + " is not the full 64 bytes");
    if ((pins.ar_addr >> 12) != ((pins.ar_addr + 64ull * pins.ar_len) >> 12))
      fail("read at " + hex(pins.ar_addr) + " crosses 4 KiB");
    r_wait_[read.id].push_back(read);
    if (on_read) on_read(read);
  }
  if (r_valid_ && pins.r_ready) {
    std::deque<MemRead>& queue = r_wait_[r_id_];
    MemRead& read = queue.front();
    ++read.sent;
    r_bursting_ = read.sent <= read.len;
    if (!r_bursting_) queue.pop_front();
    r_valid_ = false;
  }
}

}  // namespace gdv
