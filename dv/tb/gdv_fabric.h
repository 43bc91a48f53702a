#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "gdv_agents.h"
#include "gdv_events.h"

namespace gdv {

struct MemRequestPins {
  bool aw_valid = false;
  uint32_t aw_id = 0;
  uint64_t aw_addr = 0;
  uint8_t aw_len = 0;
  uint8_t aw_size = 0;
  uint8_t aw_burst = 0;
  bool aw_user = false;
  bool w_valid = false;
  std::array<uint8_t, kMemBeatBytes> w_data{};
  uint64_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_id = 0;
  uint64_t ar_addr = 0;
  uint8_t ar_len = 0;
  uint8_t ar_size = 0;
  uint8_t ar_burst = 0;
  bool r_ready = false;
};

struct MemResponsePins {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0;
  uint8_t b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_id = 0;
  std::array<uint8_t, kMemBeatBytes> r_data{};
  uint8_t r_resp = 0;
  bool r_last = false;
};

struct MemWrite {
  uint64_t serial = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  bool persistent = false;
  uint64_t aw_cycle = 0;
  uint64_t last_cycle = 0;
  uint64_t b_due = 0;
  uint64_t b_cycle = 0;
  int beats = 0;
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  Resp resp = Resp::okay;
};

struct MemRead {
  uint64_t serial = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint64_t ar_cycle = 0;
  uint64_t due = 0;
  int sent = 0;
  std::vector<Resp> resp;
};

// appliance fabric: AXI slave memory with persistence
class Fabric {
 public:
  explicit Fabric(uint64_t seed) : random_(seed), memory_(fabric_initial_byte) {}

  void reset();
  void drive(MemResponsePins& pins, uint64_t cycle);
  void observe(const MemRequestPins& pins, uint64_t cycle);
  bool idle() const;
  const std::string& error() const { return error_; }
  const PersistImage& image() const { return image_; }
  ByteMemory& memory() { return memory_; }
  size_t writes_waiting_for_b() const;

  double aw_ready = 1.0;
  double w_ready = 1.0;
  double ar_ready = 1.0;
  uint64_t b_latency_min = 160;
  uint64_t b_latency_max = 426;
  uint64_t r_latency_min = 60;
  uint64_t r_latency_max = 200;
  double b_error = 0.0;
  double r_error = 0.0;
  bool interleave_reads = true;

  // a write for which this returns true keeps its B back
  std::function<bool(const MemWrite&)> hold_b;
  // a write for which this returns true gets SLVERR
  std::function<bool(const MemWrite&)> fail_b;
  std::function<void(const MemWrite&)> on_write;
  std::function<void(const MemWrite&)> on_b;
  std::function<void(const MemRead&)> on_read;

 private:
  void fail(const std::string& what);
  bool b_blocked(const MemWrite& write, uint64_t cycle) const;

  Random random_;
  ByteMemory memory_;
  PersistImage image_;
  std::string error_;

  std::deque<MemWrite> aw_queue_;
  struct WBeat {
    std::array<uint8_t, kMemBeatBytes> data;
    uint64_t strb;
    bool last;
  };
  std::deque<WBeat> w_queue_;
  std::map<uint32_t, std::deque<MemWrite>> b_wait_;
  std::map<uint32_t, std::deque<MemRead>> r_wait_;
  uint64_t write_serial_ = 0;
  uint64_t read_serial_ = 0;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  bool b_valid_ = false;
  uint32_t b_id_ = 0;
  bool r_valid_ = false;
  uint32_t r_id_ = 0;
  bool r_bursting_ = false;
};

}  // namespace gdv
