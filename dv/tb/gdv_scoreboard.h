#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "gdv_agents.h"
#include "gdv_events.h"
#include "gdv_fabric.h"

namespace gdv {

constexpr int kWindows = 16;
constexpr int kGroups = 4;
constexpr int kVectors = 8;

// register offsets seen by hosts (BAR 0) and by firmware (APB)
namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kHostInfo = 0x004;
constexpr uint32_t kFlushReq = 0x010;
constexpr uint32_t kFlushSync = 0x020;
constexpr uint32_t kGroupBase = 0x100;
constexpr uint32_t kGroupStride = 0x20;
constexpr uint32_t kRecordLo = 0x0;
constexpr uint32_t kRecordHi = 0x4;
constexpr uint32_t kCoalesce = 0x8;
constexpr uint32_t kGroupErr = 0xC;
constexpr uint32_t kGroupSeq = 0x10;
constexpr uint32_t kMemErr = 0x200;
constexpr uint32_t kDoorbell = 0x300;
constexpr uint32_t kScratchpad = 0x400;
constexpr uint32_t kFaultHead = 0x500;
constexpr uint32_t kFaultPop = 0x510;
constexpr uint32_t kFaultCount = 0x514;
constexpr uint32_t kFaultOverflow = 0x518;
constexpr uint32_t kMsixTable = 0x800;
constexpr uint32_t kMsixStride = 0x10;
constexpr uint32_t kMsixPba = 0x900;
constexpr uint32_t kBlockId = 0x47440100;

constexpr uint16_t kApbId = 0x0000;
constexpr uint16_t kApbLinkStatus = 0x0004;
constexpr uint16_t kApbDrrWeight = 0x0010;
constexpr uint16_t kApbScratchpad = 0x0100;
constexpr uint16_t kApbHostBase = 0x1000;
constexpr uint16_t kApbHostStride = 0x400;
constexpr uint16_t kApbWinStride = 0x20;
constexpr uint16_t kApbWinBaseLo = 0x00;
constexpr uint16_t kApbWinBaseHi = 0x04;
constexpr uint16_t kApbWinSize = 0x08;
constexpr uint16_t kApbWinXlatLo = 0x0C;
constexpr uint16_t kApbWinXlatHi = 0x10;
constexpr uint16_t kApbWinAttr = 0x14;
constexpr uint16_t kApbWinEn = 0x200;
constexpr uint16_t kApbWinSetEn = 0x204;
constexpr uint16_t kApbWinClrEn = 0x208;
constexpr uint16_t kApbWinBusy = 0x20C;
}  // namespace reg

struct Window {
  bool enabled = false;
  uint64_t base = 0;
  int size_log2 = 12;
  uint64_t xlat = 0;
  bool read = false;
  bool write = false;
  bool persistent = false;
  int group = 0;
  int bar = 0;
};

enum class Fault { none = 0, miss = 1, perm = 2, burst = 3, reg = 4 };

struct Lookup {
  Fault fault = Fault::none;
  int window = -1;
  uint64_t mem_addr = 0;
  bool persistent = false;
  int group = 0;
};

struct FaultRecord {
  uint64_t addr = 0;
  uint32_t id = 0;
  uint8_t len = 0;
  uint8_t bar = 0;
  bool write = false;
  Fault cause = Fault::none;
  uint8_t size = 0;
  uint8_t burst = 0;
};

// independent checks of the invariants, from what the tests drive and what the ports show
class Scoreboard {
 public:
  void reset();

  // inputs
  void host_accept(int host, const OpPtr& op);
  void host_done(int host, const OpPtr& op);
  void apb_done(const ApbOp& op);
  void mem_write(const MemWrite& write);
  void mem_b(const MemWrite& write);
  void mem_read(const MemRead& read);
  void host_memory_write(const LandedWrite& write);
  void snapshot(const PersistImage& image, uint64_t cycle);
  // link_down runs in the fall cycle before its handshakes, link_up at the end of the rise cycle
  void link_down(int host, const std::vector<OpPtr>& in_flight);
  void link_up(int host) { link_down_[host] = false; }
  // firmware write expected on a host master, bytes as (host address, value)
  void expect_outbound(int host, uint32_t id, std::vector<std::pair<uint64_t, uint8_t>> bytes) {
    outbound_[host].push_back({id, std::move(bytes)});
  }
  void end_checks(const ByteMemory& memory, const PersistImage& image, uint64_t cycle);

  // drain sequencer: the quiesce request and acknowledge from the first cycle at each new level, every beat
  // accepted on the log port, and the power-fail snapshot that the fabric takes at the first drain_done cycle
  void quiesce_request(bool high, uint64_t cycle);
  void quiesce_ack(bool high, uint64_t cycle);
  void log_beat(const MemWEvent& beat);
  void drain_snapshot(const PersistImage& image, uint64_t cycle);
  // every accepted write has reached memory and every flush request has its record
  bool settled() const;

  Lookup lookup(int host, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst, uint8_t bar, bool write) const;
  std::deque<FaultRecord>& faults(int host) { return faults_[host]; }

  const std::string& error() const { return error_; }
  void fail(const std::string& what) {
    if (error_.empty()) error_ = what;
  }

  // statistics
  uint64_t records(int host, int group) const { return groups_[host][group].records; }
  uint64_t messages(int host, int vector) const { return messages_[host][vector]; }
  uint64_t last_record_aw_cycle(int host, int group) const { return groups_[host][group].last_record_aw_cycle; }
  uint32_t last_record_status(int host, int group) const { return groups_[host][group].last_record_status; }
  // status of the record of flush n of the group (its sequence until the first wrap), 0 while none arrived
  uint32_t record_status(int host, int group, uint64_t number) const {
    auto found = groups_[host][group].statuses.find(number);
    return found == groups_[host][group].statuses.end() ? 0 : found->second;
  }
  uint64_t success_flushes() const { return success_flushes_; }
  uint64_t error_flushes() const { return error_flushes_; }
  uint64_t snapshots_checked() const { return snapshots_; }
  uint64_t drains_checked() const { return drains_checked_; }
  uint64_t host_write_b_cycle(int host, int64_t record) const;
  size_t dropped_writes(int host, int group) const;

  bool check_data = true;
  bool persistent_errors_expected = false;
  bool read_errors_expected = false;

 private:
  struct Segment {
    uint64_t addr = 0;
    uint8_t len = 0;
    std::vector<std::pair<uint64_t, uint8_t>> bytes;
    int64_t write = -1;
  };
  struct SegmentDone {
    uint64_t serial = 0;
    uint64_t block = 0;
    std::array<uint64_t, 4> mask{};
  };
  struct HostWrite {
    uint64_t order = 0;
    int group = 0;
    bool persistent = false;
    int segments = 0;
    int segments_written = 0;
    int segments_b = 0;
    bool error = false;
    uint64_t last_b_cycle = 0;
    // first memory B with an error, 0 if none
    uint64_t error_b_cycle = 0;
    std::vector<SegmentDone> done;
    OpPtr op;
    bool dropped = false;
    bool missed = false;
    std::vector<std::pair<uint64_t, std::pair<uint8_t, int64_t>>> previous;
  };
  struct ReadSegment {
    uint64_t first = 0;
    uint64_t last = 0;
    const AxiOp* op = nullptr;
  };
  struct ExpectedRead {
    std::vector<uint8_t> value;
    std::vector<int64_t> writer;
    bool fault = false;
  };
  // flushes are counted from 1 without a wrap, and the sequence number is the low 16 bits of the count
  struct Flush {
    uint64_t number = 0;
    uint16_t seq = 0;
    uint16_t tag = 0;
    bool sync = false;
    uint64_t order = 0;
    int64_t last_write = -1;
  };
  struct GroupState {
    uint64_t issued = 0;
    uint64_t last_request = 0;
    // flush n sits at index n - 1
    std::vector<Flush> flushes;
    std::vector<int64_t> writes;
    uint64_t record_addr = 0;
    uint16_t coalesce = 0;
    uint64_t last_record = 0;
    uint64_t records = 0;
    uint64_t last_record_aw_cycle = 0;
    uint32_t last_record_status = 0;
    std::map<uint64_t, uint32_t> statuses;
    bool clear_seen = false;
    // GRP_ERR clears in stream order
    std::vector<OpPtr> clears;
    uint64_t silent = 0;
    uint64_t old_record_addr = ~uint64_t{0};
    size_t snapshot_checked = 0;
    size_t proven_writes = 0;
    // writes before this position have every memory B
    size_t settled_writes = 0;
  };
  struct MsixEntry {
    uint64_t addr = 0;
    uint32_t data = 0;
    bool masked = true;
  };
  struct HostState {
    std::vector<HostWrite> writes;
    std::deque<Segment> expected;
    std::vector<ReadSegment> reads;
    std::vector<ReadSegment> optional_reads;
    std::map<const AxiOp*, ExpectedRead> pending_reads;
    std::vector<OpPtr> in_flight;
    std::array<MsixEntry, kVectors> msix{};
    std::array<MsixEntry, kVectors> old_msix{};
  };

  Flush& add_flush(int host, int group, bool sync, uint64_t order);
  void register_write(int host, uint32_t offset, uint32_t value, uint64_t order);
  void register_read(int host, const OpPtr& op);
  void check_flush_success(int host, int group, const Flush& flush, const char* how, uint64_t cycle);
  uint64_t last_complete_flush(int host, int group, int64_t& open_write);
  void check_register_read(int host, const OpPtr& op);
  void write_finished(int host, int64_t index);
  void late_miss(int host, const OpPtr& op);
  void push_fault(int host, const AxiOp& op, Fault cause);
  void check_drain_point(int host, const AxiOp& op);
  void check_quiesced_writes(const PersistImage& image, uint64_t cycle);
  void check_drain_log(uint64_t cycle);

  std::string error_;
  std::array<std::array<Window, kWindows>, kHosts> windows_{};
  std::array<std::array<GroupState, kGroups>, kHosts> groups_{};
  std::array<HostState, kHosts> hosts_{};
  std::array<std::deque<FaultRecord>, kHosts> faults_{};
  std::array<bool, kHosts> link_down_{};
  std::array<std::vector<std::pair<uint32_t, std::vector<std::pair<uint64_t, uint8_t>>>>, kHosts> outbound_{};
  std::array<std::array<uint64_t, kVectors>, kHosts> messages_{};
  std::unordered_map<uint64_t, std::pair<uint8_t, int64_t>> shadow_;
  std::unordered_map<uint64_t, std::pair<int, int64_t>> segment_by_serial_;
  uint64_t success_flushes_ = 0;
  uint64_t error_flushes_ = 0;
  uint64_t snapshots_ = 0;

  // the current or last quiesce: first cycle of the request, of its fall and of the acknowledge, or kNone
  static constexpr uint64_t kNone = ~uint64_t{0};
  struct Quiesce {
    uint64_t rise = kNone;
    uint64_t fall = kNone;
    uint64_t ack = kNone;
    uint64_t count = 0;
    int beats = 0;
    std::array<uint8_t, 2 * kMemBeatBytes> log{};
    bool log_complete = false;
  };
  Quiesce quiesce_;
  std::array<size_t, kHosts> quiesce_checked_{};
  std::array<bool, kHosts> link_fell_{};
  uint64_t drains_checked_ = 0;
};

}  // namespace gdv
