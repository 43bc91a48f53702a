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
  if (error_.empty()) error_ = what;
}

void Fabric::WritePort::clear() {
  aw_queue.clear();
  w_queue.clear();
  b_wait.clear();
  serial = 0;
  aw_ready = w_ready = b_valid = false;
  b_id = 0;
}

void Fabric::reset() {
  memory_.clear();
  image_.clear();
  snapshot_.clear();
  snapshots_ = 0;
  done_seen_ = false;
  memory_port_.clear();
  memory_port_.name = "memory port";
  memory_port_.random = &random_;
  log_port_.clear();
  log_port_.name = "log port";
  log_port_.log = true;
  log_port_.random = &log_random_;
  r_wait_.clear();
  read_serial_ = 0;
  ar_ready_ = r_valid_ = r_bursting_ = false;
}

bool Fabric::idle() const {
  for (const WritePort* port : {&memory_port_, &log_port_}) {
    if (!port->aw_queue.empty() || !port->w_queue.empty()) return false;
    for (const auto& entry : port->b_wait) {
      if (!entry.second.empty()) return false;
    }
  }
  for (const auto& entry : r_wait_) {
    if (!entry.second.empty()) return false;
  }
  return true;
}

size_t Fabric::writes_waiting_for_b() const {
  size_t count = 0;
  for (const auto& entry : memory_port_.b_wait) count += entry.second.size();
  return count;
}

size_t Fabric::log_writes_waiting_for_b() const {
  size_t count = 0;
  for (const auto& entry : log_port_.b_wait) count += entry.second.size();
  return count;
}

Fabric::PortView Fabric::memory_view() const {
  return {aw_ready, w_ready, b_latency_min, b_latency_max, b_error, hold_b, fail_b, on_write, on_b};
}

Fabric::PortView Fabric::log_view() const {
  return {log.aw_ready, log.w_ready, log.b_latency_min, log.b_latency_max, log.b_error,
          log.hold_b,   log.fail_b,  log.on_write,      log.on_b};
}

void Fabric::drive_writes(WritePort& port, const PortView& view, MemResponsePins& pins, uint64_t cycle) {
  port.aw_ready = port.random->chance(view.aw_ready);
  port.w_ready = port.random->chance(view.w_ready);

  // oldest due B over all IDs, each ID in order
  if (!port.b_valid) {
    uint64_t best_due = ~uint64_t{0};
    for (const auto& entry : port.b_wait) {
      if (entry.second.empty()) continue;
      const MemWrite& head = entry.second.front();
      if (head.last_cycle == 0 || head.b_due > cycle || (view.hold_b && view.hold_b(head))) continue;
      if (head.b_due < best_due) {
        best_due = head.b_due;
        port.b_id = entry.first;
        port.b_valid = true;
      }
    }
  }

  pins.aw_ready = port.aw_ready;
  pins.w_ready = port.w_ready;
  pins.b_valid = port.b_valid;
  if (port.b_valid) {
    pins.b_id = port.b_id;
    pins.b_resp = static_cast<uint8_t>(port.b_wait[port.b_id].front().resp);
  }
}

void Fabric::observe_writes(WritePort& port, const PortView& view, const MemRequestPins& pins, uint64_t cycle) {
  const std::string name = port.name;
  if (pins.aw_valid && port.aw_ready) {
    MemWrite write;
    write.serial = port.serial++;
    write.log = port.log;
    write.id = pins.aw_id;
    write.addr = pins.aw_addr;
    write.len = pins.aw_len;
    write.persistent = pins.aw_user;
    write.aw_cycle = cycle;
    if (pins.aw_burst != 1) fail(name + ": AWBURST " + std::to_string(pins.aw_burst) + " is not INCR");
    if (pins.aw_size != 6) fail(name + ": AWSIZE " + std::to_string(pins.aw_size) + " is not the full 64 bytes");
    if ((pins.aw_addr >> 12) != ((pins.aw_addr + 64ull * pins.aw_len) >> 12))
      fail(name + ": write at " + hex(pins.aw_addr) + " crosses 4 KiB");
    port.aw_queue.push_back(write);
    port.b_wait[write.id].push_back(write);
  }
  if (pins.w_valid && port.w_ready) port.w_queue.push_back({pins.w_data, pins.w_strb, pins.w_last});

  // pair data with addresses in order
  while (!port.aw_queue.empty() && !port.w_queue.empty()) {
    MemWrite& write = port.aw_queue.front();
    const WBeat beat = port.w_queue.front();
    port.w_queue.pop_front();
    const uint64_t beat_addr = (write.addr & ~uint64_t{63}) + 64ull * write.beats;
    for (int lane = 0; lane < kMemBeatBytes; ++lane) {
      if ((beat.strb >> lane) & 1) write.bytes.emplace_back(beat_addr + lane, beat.data[lane]);
    }
    const bool final_beat = write.beats == write.len;
    ++write.beats;
    if (beat.last != final_beat) {
      fail(name + ": WLAST " + std::to_string(beat.last) + " on beat " + std::to_string(write.beats) + " of a " +
           std::to_string(write.len + 1) + "-beat write to " + hex(write.addr));
    }
    if (final_beat || beat.last) {
      write.last_cycle = cycle;
      write.b_due = cycle + port.random->range(view.b_latency_min, view.b_latency_max);
      write.resp =
          port.random->chance(view.b_error) || (view.fail_b && view.fail_b(write)) ? Resp::slverr : Resp::okay;
      for (MemWrite& waiting : port.b_wait[write.id]) {
        if (waiting.serial == write.serial) {
          waiting = write;
          break;
        }
      }
      if (view.on_write) view.on_write(write);
      port.aw_queue.pop_front();
    }
  }

  // B: the data is stored, and protected when persistent and OKAY
  if (port.b_valid && pins.b_ready) {
    std::deque<MemWrite>& queue = port.b_wait[port.b_id];
    MemWrite write = queue.front();
    queue.pop_front();
    write.b_cycle = cycle;
    const uint64_t writer = write.serial | (port.log ? kLogWriter : 0);
    for (const auto& byte : write.bytes) {
      memory_.write(byte.first, byte.second);
      if (write.persistent && write.resp == Resp::okay) image_.write(byte.first, byte.second, writer);
    }
    port.b_valid = false;
    if (view.on_b) view.on_b(write);
  }
}

void Fabric::drive(MemResponsePins& pins, uint64_t cycle) {
  drive_writes(memory_port_, memory_view(), pins, cycle);
  ar_ready_ = random_.chance(ar_ready);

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

  pins.ar_ready = ar_ready_;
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
  observe_writes(memory_port_, memory_view(), pins, cycle);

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
    if (pins.ar_burst != 1) fail("memory port: ARBURST " + std::to_string(pins.ar_burst) + " is not INCR");
    if (pins.ar_size != 6) fail("memory port: ARSIZE " + std::to_string(pins.ar_size) + " is not the full 64 bytes");
    if ((pins.ar_addr >> 12) != ((pins.ar_addr + 64ull * pins.ar_len) >> 12))
      fail("memory port: read at " + hex(pins.ar_addr) + " crosses 4 KiB");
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

void Fabric::drive_log(MemResponsePins& pins, uint64_t cycle) { drive_writes(log_port_, log_view(), pins, cycle); }

void Fabric::observe_log(const MemRequestPins& pins, uint64_t cycle) {
  observe_writes(log_port_, log_view(), pins, cycle);
}

void Fabric::observe_done(bool done, uint64_t cycle) {
  if (done && !done_seen_) {
    snapshot_ = image_;
    ++snapshots_;
    if (on_snapshot) on_snapshot(image_, cycle);
  }
  done_seen_ = done;
}

}  // namespace gdv
