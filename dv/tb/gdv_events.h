#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <unordered_map>

namespace gdv {

constexpr int kHosts = 4;
constexpr int kHostBeatBytes = 32;
constexpr int kMemBeatBytes = 64;
constexpr int kFwBeatBytes = 32;

enum class Resp : uint8_t { okay = 0, exokay = 1, slverr = 2, decerr = 3 };

// every event carries the cycle of the clock edge that completed its handshake, counted from the start of
// the run with reset included. The host field is the host port, or -1 on the memory, link and firmware ports.
// serial counts handshakes on that channel of that port since the last global reset, from 0.

struct AddrEvent {
  uint64_t cycle = 0;
  int host = -1;
  uint64_t serial = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  // bar on the host slave, persistent bit on memory and link AW, zero elsewhere
  uint8_t user = 0;
};

struct WideWEvent {
  uint64_t cycle = 0;
  int host = -1;
  uint64_t serial = 0;
  std::array<uint8_t, kHostBeatBytes> data{};
  uint32_t strb = 0;
  bool last = false;
};

struct WideREvent {
  uint64_t cycle = 0;
  int host = -1;
  uint64_t serial = 0;
  uint32_t id = 0;
  std::array<uint8_t, kHostBeatBytes> data{};
  Resp resp = Resp::okay;
  bool last = false;
};

struct MemWEvent {
  uint64_t cycle = 0;
  uint64_t serial = 0;
  std::array<uint8_t, kMemBeatBytes> data{};
  uint64_t strb = 0;
  bool last = false;
};

struct MemREvent {
  uint64_t cycle = 0;
  uint64_t serial = 0;
  uint32_t id = 0;
  std::array<uint8_t, kMemBeatBytes> data{};
  Resp resp = Resp::okay;
  bool last = false;
};

struct BEvent {
  uint64_t cycle = 0;
  int host = -1;
  uint64_t serial = 0;
  uint32_t id = 0;
  Resp resp = Resp::okay;
};

// one completed APB transfer, reported at the edge where pready was sampled high
struct ApbEvent {
  uint64_t cycle = 0;
  uint16_t addr = 0;
  bool write = false;
  uint32_t wdata = 0;
  uint8_t strb = 0;
  uint8_t prot = 0;
  uint32_t rdata = 0;
  bool slverr = false;
};

// first cycle the new level of host_link_up is sampled
struct LinkEvent {
  uint64_t cycle = 0;
  int host = 0;
  bool up = false;
};

// asserted in the first cycle rst_n is sampled low, released in the first cycle it is sampled high again
struct ResetEvent {
  uint64_t cycle = 0;
  bool asserted = false;
};

// level ports of the drain sequencer and the mirroring engine. Levels are reported in the first cycle they are
// sampled at their new value, and the log and link ports' handshakes as on the other ports, with host -1. A run
// starts with mirror_link_up high and every other level low. A level that changes during a reset is reported in
// the first cycle after it.
struct LevelEvent {
  uint64_t cycle = 0;
  bool level = false;
};

// pwr_fail_n sampled at one rising edge of the clock, reported every cycle while it is low and once when it rises
struct PowerEvent {
  uint64_t cycle = 0;
  bool failing = false;
};

// protected image of the fabric, holding only bytes of persistent writes whose B has been sent. Each byte
// keeps the serial of the memory AW that last wrote it, or for the drain log port the serial of its log AW with
// kLogWriter set.
constexpr uint64_t kLogWriter = uint64_t{1} << 63;

class PersistImage {
 public:
  struct Line {
    std::array<uint8_t, kMemBeatBytes> data{};
    std::array<uint64_t, kMemBeatBytes> writer{};
    uint64_t valid = 0;
  };

  void write(uint64_t addr, uint8_t value, uint64_t writer) {
    Line& line = lines_[addr / kMemBeatBytes];
    const int offset = static_cast<int>(addr % kMemBeatBytes);
    line.data[offset] = value;
    line.writer[offset] = writer;
    line.valid |= uint64_t{1} << offset;
  }

  bool read(uint64_t addr, uint8_t* value, uint64_t* writer) const {
    auto found = lines_.find(addr / kMemBeatBytes);
    if (found == lines_.end()) return false;
    const int offset = static_cast<int>(addr % kMemBeatBytes);
    if (!((found->second.valid >> offset) & 1)) return false;
    if (value) *value = found->second.data[offset];
    if (writer) *writer = found->second.writer[offset];
    return true;
  }

  void clear() { lines_.clear(); }
  const std::unordered_map<uint64_t, Line>& lines() const { return lines_; }

 private:
  std::unordered_map<uint64_t, Line> lines_;
};

// power-fail snapshot at the end of a cycle, with images that are only valid during the call. The partner
// image holds the bytes that the partner appliance has protected, at link addresses with bits 63:52 cleared, and
// each byte keeps the serial of the link AW that last wrote it.
struct SnapshotEvent {
  uint64_t cycle = 0;
  const PersistImage* image = nullptr;
  const PersistImage* partner = nullptr;
};

// contents of memory that was never written, so that reads of it can be predicted
inline uint8_t fabric_initial_byte(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x ^ (x >> 17));
}

inline uint8_t host_initial_byte(int host, uint64_t addr) {
  return static_cast<uint8_t>(fabric_initial_byte(addr ^ (uint64_t(host + 1) << 56)) ^ 0x5A);
}

// events of one cycle are reported in this order: reset, link, APB, the slave AW, AR, W, B and R of each host
// in turn, the bridge memory port AW, W, B, AR and R, the memory port AW, W, B, AR and R, the master AW, W, B, AR
// and R of each host in turn, the firmware port AW, W, B, AR and R, then the drain sequencer's events and the
// mirroring engine's events, each in the order declared below, and the snapshot last.
class Observer {
 public:
  virtual ~Observer() = default;

  virtual void on_reset(const ResetEvent&) {}
  virtual void on_link(const LinkEvent&) {}
  virtual void on_apb(const ApbEvent&) {}

  // host slave (hin_*)
  virtual void on_host_in_aw(const AddrEvent&) {}
  virtual void on_host_in_w(const WideWEvent&) {}
  virtual void on_host_in_b(const BEvent&) {}
  virtual void on_host_in_ar(const AddrEvent&) {}
  virtual void on_host_in_r(const WideREvent&) {}

  // host master (hout_*)
  virtual void on_host_out_aw(const AddrEvent&) {}
  virtual void on_host_out_w(const WideWEvent&) {}
  virtual void on_host_out_b(const BEvent&) {}
  virtual void on_host_out_ar(const AddrEvent&) {}
  virtual void on_host_out_r(const WideREvent&) {}

  // bridge memory master (bmem_*), between the bridge and the mirroring engine
  virtual void on_bmem_aw(const AddrEvent&) {}
  virtual void on_bmem_w(const MemWEvent&) {}
  virtual void on_bmem_b(const BEvent&) {}
  virtual void on_bmem_ar(const AddrEvent&) {}
  virtual void on_bmem_r(const MemREvent&) {}

  // memory master into the fabric (mem_*), the fabric side of the mirroring engine
  virtual void on_mem_aw(const AddrEvent&) {}
  virtual void on_mem_w(const MemWEvent&) {}
  virtual void on_mem_b(const BEvent&) {}
  virtual void on_mem_ar(const AddrEvent&) {}
  virtual void on_mem_r(const MemREvent&) {}

  // firmware slave (fw_*)
  virtual void on_fw_aw(const AddrEvent&) {}
  virtual void on_fw_w(const WideWEvent&) {}
  virtual void on_fw_b(const BEvent&) {}
  virtual void on_fw_ar(const AddrEvent&) {}
  virtual void on_fw_r(const WideREvent&) {}

  // drain sequencer: its apb slave, pwr_fail_n, the quiesce pair between it and the bridge, the log master
  // (log_*) and the power-controller outputs
  virtual void on_drain_apb(const ApbEvent&) {}
  virtual void on_power(const PowerEvent&) {}
  virtual void on_quiesce_req(const LevelEvent&) {}
  virtual void on_quiesce_ack(const LevelEvent&) {}
  virtual void on_log_aw(const AddrEvent&) {}
  virtual void on_log_w(const MemWEvent&) {}
  virtual void on_log_b(const BEvent&) {}
  virtual void on_drain_done(const LevelEvent&) {}
  virtual void on_drain_ok(const LevelEvent&) {}
  virtual void on_drain_irq(const LevelEvent&) {}

  // mirroring engine: mirror_link_up, its apb slave, the link master (link_*, 64-bit address) and mirror_irq
  virtual void on_mirror_link_up(const LevelEvent&) {}
  virtual void on_mirror_apb(const ApbEvent&) {}
  virtual void on_link_aw(const AddrEvent&) {}
  virtual void on_link_w(const MemWEvent&) {}
  virtual void on_link_b(const BEvent&) {}
  virtual void on_mirror_irq(const LevelEvent&) {}

  virtual void on_snapshot(const SnapshotEvent&) {}

  // after the last cycle of a test, with every port idle
  virtual void on_end(uint64_t /*cycle*/) {}

  // first mismatch found so far, empty while none
  virtual std::string first_error() const { return {}; }
};

// provided by the reference model
std::unique_ptr<Observer> make_reference_model();

}  // namespace gdv
