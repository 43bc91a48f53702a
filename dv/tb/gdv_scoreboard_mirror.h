#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <unordered_map>
#include <vector>

#include "gdv_events.h"
#include "gdv_model_mirror.h"

namespace gdv {

// invariants of the mirroring engine at its ports, with the treatment of each write taken from the reference
// model. The model must be attached to the harness ahead of the scoreboard, so that it has seen every event and
// classed every write that has left the check before the scoreboard asks.
class MirrorScoreboard : public Observer {
 public:
  MirrorScoreboard(const PersistImage& local, const PersistImage& partner, const model::MirrorModel& model)
      : local_(local), partner_(partner), model_(model) {}

  void on_reset(const ResetEvent&) override;
  void on_bmem_aw(const AddrEvent&) override;
  void on_bmem_w(const MemWEvent&) override;
  void on_bmem_b(const BEvent&) override;
  void on_mem_aw(const AddrEvent&) override;
  void on_mem_w(const MemWEvent&) override;
  void on_mem_b(const BEvent&) override;
  void on_link_aw(const AddrEvent&) override;
  void on_link_w(const MemWEvent&) override;
  void on_link_b(const BEvent&) override;
  void on_snapshot(const SnapshotEvent&) override;
  void on_end(uint64_t cycle) override;

  std::string first_error() const override { return error_; }

  uint64_t copied() const { return copied_; }
  uint64_t okay_copied() const { return okay_copied_; }
  uint64_t bytes_compared() const { return bytes_compared_; }
  uint64_t snapshot_bytes() const { return snapshot_bytes_; }

 private:
  static constexpr uint64_t kNone = ~uint64_t{0};
  static constexpr int kIds = 4;

  struct Write {
    uint64_t model_index = kNone;
    uint32_t id = 0;
    uint64_t addr = 0;
    uint8_t len = 0;
    bool persistent = false;
    std::vector<MemWEvent> beats;
    bool on_fabric = false;
    int fabric_beats = 0;
    uint64_t fabric_b = kNone;
    Resp fabric_resp = Resp::okay;
    bool linked = false;
    int link_beats = 0;
    uint64_t link_b = kNone;
    Resp link_resp = Resp::okay;
    uint64_t bridge_b = kNone;
    Resp bridge_resp = Resp::okay;
  };

  void fail(uint64_t cycle, const std::string& what);
  std::string name(size_t index) const;
  void check_beat(size_t index, int beat, const MemWEvent& event, const char* side);
  bool value_at(const Write& write, uint64_t addr, uint8_t& value) const;
  model::Treatment treatment(size_t index) const;

  const PersistImage& local_;
  const PersistImage& partner_;
  const model::MirrorModel& model_;
  std::string error_;

  std::vector<Write> writes_;
  size_t next_bridge_w_ = 0;
  std::array<std::deque<size_t>, kIds> to_fabric_{};
  std::array<std::deque<size_t>, kIds> fabric_b_{};
  std::array<std::deque<size_t>, kIds> to_link_{};
  std::array<std::deque<size_t>, kIds> link_b_{};
  std::array<std::deque<size_t>, kIds> bridge_b_{};
  std::deque<size_t> fabric_w_;
  std::deque<size_t> link_w_;
  std::deque<MemWEvent> early_fabric_w_;
  std::deque<MemWEvent> early_link_w_;
  // last persistent write and last link write of each byte, by write index
  std::unordered_map<uint64_t, size_t> last_persistent_;
  std::unordered_map<uint64_t, size_t> last_linked_;

  uint64_t copied_ = 0;
  uint64_t okay_copied_ = 0;
  uint64_t bytes_compared_ = 0;
  uint64_t snapshot_bytes_ = 0;
};

}  // namespace gdv
