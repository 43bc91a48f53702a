#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <string>

#include "gdv_agents.h"
#include "gdv_events.h"
#include "gdv_fabric.h"

namespace gdv {

constexpr int kLinkIds = 128;
constexpr int kLinkBaseShift = 52;
constexpr uint64_t kLinkLocalMask = (uint64_t{1} << kLinkBaseShift) - 1;

// mirror link controller with the partner appliance behind it: an AXI write slave that keeps same-ID order and
// answers each burst once the partner has protected it. The link address carries the partner base in bits 63:52,
// and the partner image is kept at the local address below them.
class LinkController {
 public:
  explicit LinkController(uint64_t seed) : random_(seed) { reset(); }

  // global reset: outstanding bursts are forgotten, the link comes up, the partner image stays
  void reset();
  void drive(MemResponsePins& pins, uint64_t cycle);
  void observe(const MemRequestPins& pins, uint64_t cycle);
  bool idle() const;
  const std::string& error() const { return error_; }

  // mirror_link_up. A drop cuts every burst not yet answered, and every burst taken while the link is down.
  void set_link_up(bool up) { link_up_ = up; }
  bool link_up() const { return link_up_; }

  // withhold B of one ID, or of every ID with -1, from the given cycle on, until released
  void hang(int id, uint64_t from_cycle);
  void release(int id);
  bool hung(int id, uint64_t cycle) const;

  // partner image of protected bytes, and its copy at the last power-fail snapshot
  const PersistImage& image() const { return image_; }
  const PersistImage& snapshot() const { return snapshot_; }
  void take_snapshot() { snapshot_ = image_; }
  void clear_image() {
    image_.clear();
    snapshot_.clear();
  }

  size_t bursts_waiting_for_b() const;
  size_t bursts_waiting_for_b(uint32_t id) const;
  uint64_t bursts() const { return serial_; }
  uint64_t w_beats() const { return w_beats_; }
  uint64_t cut_bursts() const { return cut_; }

  double aw_ready = 1.0;
  double w_ready = 1.0;
  uint64_t b_latency_min = 160;
  uint64_t b_latency_max = 426;
  // B of a cut burst, after its last W beat or after the drop, whichever is later
  uint64_t cut_latency_min = 8;
  uint64_t cut_latency_max = 40;
  double b_error = 0.0;
  // bits 63:52 every link address must carry, or -1 to take any
  int64_t expected_base = -1;

  // a burst for which this returns true keeps its B back
  std::function<bool(const MemWrite&)> hold_b;
  // a burst for which this returns true gets SLVERR
  std::function<bool(const MemWrite&)> fail_b;
  std::function<void(const MemWrite&)> on_write;
  std::function<void(const MemWrite&)> on_b;

 private:
  struct Burst {
    MemWrite write;
    bool cut = false;
    uint64_t cut_cycle = 0;
  };
  struct WBeat {
    std::array<uint8_t, kMemBeatBytes> data;
    uint64_t strb;
    bool last;
  };

  void fail(const std::string& what);
  void cut_all(uint64_t cycle);
  void set_due(Burst& burst);

  Random random_;
  PersistImage image_;
  PersistImage snapshot_;
  std::string error_;

  // bursts still owed W, by ID and serial
  std::deque<std::pair<uint32_t, uint64_t>> aw_queue_;
  std::deque<WBeat> w_queue_;
  std::map<uint32_t, std::deque<Burst>> b_wait_;
  uint64_t serial_ = 0;
  uint64_t w_beats_ = 0;
  uint64_t cut_ = 0;
  bool link_up_ = true;
  bool link_seen_ = true;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool b_valid_ = false;
  uint32_t b_id_ = 0;
  std::array<uint64_t, kLinkIds> hang_from_{};
  uint64_t hang_all_from_ = ~uint64_t{0};
};

}  // namespace gdv
