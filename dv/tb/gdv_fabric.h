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
  // written through the drain log port, with its own serials
  bool log = false;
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

// B timing, errors and hooks of one write port
struct WritePortSettings {
  double aw_ready = 1.0;
  double w_ready = 1.0;
  uint64_t b_latency_min = 160;
  uint64_t b_latency_max = 426;
  double b_error = 0.0;

  // a write for which this returns true keeps its B back
  std::function<bool(const MemWrite&)> hold_b;
  // a write for which this returns true gets SLVERR
  std::function<bool(const MemWrite&)> fail_b;
  std::function<void(const MemWrite&)> on_write;
  std::function<void(const MemWrite&)> on_b;
};

// appliance fabric: AXI slave memory with persistence, with the bridge's memory port and the drain sequencer's log
// port as its two write masters. Each port has its own ID space and keeps same-ID order.
class Fabric {
 public:
  explicit Fabric(uint64_t seed) : random_(seed), log_random_(seed ^ 0x106ull), memory_(fabric_initial_byte) {
    reset();
  }

  void reset();
  void drive(MemResponsePins& pins, uint64_t cycle);
  void observe(const MemRequestPins& pins, uint64_t cycle);
  void drive_log(MemResponsePins& pins, uint64_t cycle);
  void observe_log(const MemRequestPins& pins, uint64_t cycle);
  // drain_done as sampled this cycle: its first high cycle takes a power-fail snapshot
  void observe_done(bool done, uint64_t cycle);
  bool idle() const;
  const std::string& error() const { return error_; }
  const PersistImage& image() const { return image_; }
  ByteMemory& memory() { return memory_; }
  size_t writes_waiting_for_b() const;
  size_t log_writes_waiting_for_b() const;
  // protected image at the last power-fail snapshot, and the count of snapshots since reset
  const PersistImage& snapshot() const { return snapshot_; }
  uint64_t snapshots() const { return snapshots_; }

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

  // the log port
  WritePortSettings log;
  std::function<void(const PersistImage&, uint64_t)> on_snapshot;

 private:
  struct WBeat {
    std::array<uint8_t, kMemBeatBytes> data;
    uint64_t strb;
    bool last;
  };
  struct WritePort {
    const char* name = "";
    bool log = false;
    Random* random = nullptr;
    std::deque<MemWrite> aw_queue;
    std::deque<WBeat> w_queue;
    std::map<uint32_t, std::deque<MemWrite>> b_wait;
    uint64_t serial = 0;
    bool aw_ready = false;
    bool w_ready = false;
    bool b_valid = false;
    uint32_t b_id = 0;
    void clear();
  };
  // settings of one port by reference, so the memory port keeps its own members
  struct PortView {
    double aw_ready;
    double w_ready;
    uint64_t b_latency_min;
    uint64_t b_latency_max;
    double b_error;
    const std::function<bool(const MemWrite&)>& hold_b;
    const std::function<bool(const MemWrite&)>& fail_b;
    const std::function<void(const MemWrite&)>& on_write;
    const std::function<void(const MemWrite&)>& on_b;
  };

  void fail(const std::string& what);
  PortView memory_view() const;
  PortView log_view() const;
  void drive_writes(WritePort& port, const PortView& view, MemResponsePins& pins, uint64_t cycle);
  void observe_writes(WritePort& port, const PortView& view, const MemRequestPins& pins, uint64_t cycle);

  Random random_;
  Random log_random_;
  ByteMemory memory_;
  PersistImage image_;
  PersistImage snapshot_;
  uint64_t snapshots_ = 0;
  bool done_seen_ = false;
  std::string error_;

  WritePort memory_port_;
  WritePort log_port_;
  std::map<uint32_t, std::deque<MemRead>> r_wait_;
  uint64_t read_serial_ = 0;
  bool ar_ready_ = false;
  bool r_valid_ = false;
  uint32_t r_id_ = 0;
  bool r_bursting_ = false;
};

}  // namespace gdv
