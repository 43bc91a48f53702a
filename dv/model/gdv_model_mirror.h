#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "gdv_events.h"

namespace gdv {
namespace model {

namespace mirror_reg {
constexpr uint16_t kId = 0x00;
constexpr uint16_t kCtrl = 0x04;
constexpr uint16_t kCmd = 0x08;
constexpr uint16_t kStatus = 0x0C;
constexpr uint16_t kIrqEnable = 0x10;
constexpr uint16_t kState = 0x14;
constexpr uint16_t kBase = 0x18;
constexpr uint16_t kTimeout = 0x1C;
constexpr uint16_t kMissed = 0x20;
constexpr uint16_t kHeld = 0x24;

constexpr uint32_t kBlockId = 0x47444D01u;
constexpr uint32_t kTimeoutReset = 0x100000u;
constexpr uint32_t kTimeoutMask = 0xFFFFFFu;
constexpr uint32_t kBaseMask = 0xFFFu;

constexpr uint32_t kEn = 1u << 0;
constexpr uint32_t kResume = 1u << 0;

constexpr uint32_t kLinkErr = 1u << 0;
constexpr uint32_t kTimeoutBit = 1u << 1;
constexpr uint32_t kLinkDown = 1u << 2;
constexpr uint32_t kStaleTimeout = 1u << 3;
constexpr uint32_t kMissedBit = 1u << 4;
constexpr uint32_t kStatusMask = 0x1Fu;

constexpr int kStateShift = 0;
constexpr int kLinkUpShift = 2;
constexpr int kOutstandingShift = 4;
constexpr int kOwedShift = 16;
constexpr uint32_t kCountMask = 0x3FFu;
}  // namespace mirror_reg

enum class MirrorState : uint8_t { off = 0, sync = 1, broken = 2 };
enum class Treatment : uint8_t { pending, plain, mirrored, broken };

const char* state_name(MirrorState state);
const char* treatment_name(Treatment treatment);

constexpr int kMirrorIds = 4;
constexpr int kMirrorEntries = 256;
constexpr int kMirrorRingSlots = 128;
constexpr int kMirrorBlockShift = 8;
constexpr uint64_t kMirrorLocalMask = (uint64_t{1} << 52) - 1;
constexpr uint64_t kNoCycle = ~uint64_t{0};

// one write of the bridge, from its AW on the bridge side to its B there
struct MirrorWrite {
  uint64_t index = 0;
  uint32_t awid = 0;
  int id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint8_t burst = 0;
  bool persistent = false;
  uint64_t bridge_aw = kNoCycle;
  std::vector<MemWEvent> beats;

  uint64_t stage2 = kNoCycle;
  uint64_t leave = kNoCycle;
  Treatment treatment = Treatment::pending;
  uint64_t base = 0;

  uint64_t fabric_aw = kNoCycle;
  uint64_t fabric_serial = 0;
  int fabric_beats = 0;
  uint64_t fabric_b = kNoCycle;
  Resp fabric_resp = Resp::okay;

  uint64_t link_aw = kNoCycle;
  uint64_t link_serial = 0;
  int link_beats = 0;
  uint64_t link_first_w = kNoCycle;
  uint64_t link_last_w = kNoCycle;
  uint64_t link_b = kNoCycle;
  uint64_t link_match = kNoCycle;
  Resp link_resp = Resp::okay;
  uint64_t link_record = ~uint64_t{0};
  bool failed = false;
  uint64_t fail_cycle = kNoCycle;

  uint64_t bridge_b = kNoCycle;
  Resp bridge_resp = Resp::okay;
  bool missed = false;

  uint64_t block() const { return (addr & kMirrorLocalMask) >> kMirrorBlockShift; }
  bool mirrored() const { return treatment == Treatment::mirrored; }
  bool both_okay() const {
    return mirrored() && !failed && fabric_b != kNoCycle && fabric_resp == Resp::okay && link_match != kNoCycle &&
           link_resp == Resp::okay;
  }
};

// registers and counters as they stand during one cycle
struct MirrorRegs {
  MirrorState state = MirrorState::off;
  bool link_up = true;
  uint32_t status = 0;
  uint32_t irq_enable = 0;
  uint32_t base = 0;
  uint32_t timeout = mirror_reg::kTimeoutReset;
  uint32_t missed = 0;
  uint32_t held_low = 0;
  uint32_t held_high = 0;
  // link bursts outstanding: low drops at the B handshake, high at its match one cycle later
  uint32_t outstanding_low = 0;
  uint32_t outstanding_high = 0;
  uint32_t owed = 0;
  // owed less the owed Bs handshaken in the last cycle, which one reading drops at the handshake
  uint32_t owed_low = 0;
};

// what the model saw and decided, for the tests
struct MirrorStats {
  uint64_t writes = 0;
  uint64_t mirrored = 0;
  uint64_t broken = 0;
  uint64_t plain = 0;
  uint64_t bridge_b = 0;
  uint64_t link_aw = 0;
  uint64_t link_b_matched = 0;
  uint64_t link_b_dropped = 0;
  uint64_t failed = 0;
  uint64_t breaks = 0;
  uint64_t timeouts = 0;
  uint64_t stale_timeouts = 0;
  uint64_t held_cycles = 0;
  uint64_t apb = 0;
  uint64_t refused = 0;
  uint64_t images_checked = 0;
  uint64_t bytes_compared = 0;
  std::array<uint64_t, 4> missed_kinds{};
};

// a break as the model found it
struct MirrorBreak {
  uint64_t cycle = 0;
  uint32_t causes = 0;
  // link B matched in the break cycle, by ID, and writes failed by it
  std::array<bool, kMirrorIds> matched{};
  uint64_t failed = 0;
  bool en_cleared = false;
};

struct MirrorExpiry {
  uint64_t cycle = 0;
  int id = 0;
  MirrorState state = MirrorState::off;
  bool matched = false;
  uint64_t failed = 0;
};

class MirrorModel : public Observer {
 public:
  MirrorModel();

  void on_reset(const ResetEvent&) override;
  void on_bmem_aw(const AddrEvent&) override;
  void on_bmem_w(const MemWEvent&) override;
  void on_bmem_b(const BEvent&) override;
  void on_bmem_ar(const AddrEvent&) override;
  void on_bmem_r(const MemREvent&) override;
  void on_mem_aw(const AddrEvent&) override;
  void on_mem_w(const MemWEvent&) override;
  void on_mem_b(const BEvent&) override;
  void on_mem_ar(const AddrEvent&) override;
  void on_mem_r(const MemREvent&) override;
  void on_mirror_link_up(const LevelEvent&) override;
  void on_mirror_apb(const ApbEvent&) override;
  void on_link_aw(const AddrEvent&) override;
  void on_link_w(const MemWEvent&) override;
  void on_link_b(const BEvent&) override;
  void on_mirror_irq(const LevelEvent&) override;
  void on_snapshot(const SnapshotEvent&) override;
  void on_end(uint64_t cycle) override;

  std::string first_error() const override { return errors_.empty() ? std::string() : errors_.front(); }
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t mismatch_count() const { return mismatches_; }

  // with every AW and B channel of the engine's masters always ready, the model also checks that no AW or B
  // waits longer than the engine's own holds and budgets allow
  void set_strict_timing(bool strict) { strict_ = strict; }

  // steps every cycle before now - 1, all of whose events have been seen when the harness is at cycle now
  void settle(uint64_t now) { catch_up(now, false); }

  // copies compared over every byte whose last persistent write was mirrored with both copies OKAY, and the
  // partner image against the link traffic
  void check_images(const PersistImage& local, const PersistImage& partner, uint64_t cycle);

  // queries for the tests; cycles are those of the observer events
  const MirrorStats& stats() const { return stats_; }
  const MirrorRegs& regs() const { return regs_; }
  MirrorState state() const { return regs_.state; }
  const std::vector<MirrorBreak>& breaks() const { return breaks_; }
  const std::vector<MirrorExpiry>& expiries() const { return expiries_; }
  const MirrorWrite* write(uint64_t index) const;
  const MirrorWrite* last_write_to(uint64_t addr) const;
  // the latest write of the AWID whose burst starts at the memory address, or null
  const MirrorWrite* latest_write(uint64_t addr, uint32_t awid) const;
  const std::deque<MirrorWrite>& writes() const { return writes_; }
  uint64_t writes_seen() const { return next_index_; }
  // the cycle in which the model predicts the ID's oldest waiting write to time out, or kNoCycle
  uint64_t expiry_due(int id) const;
  uint32_t owed(int id) const { return owed_[id]; }
  uint64_t last_stepped() const { return stepped_; }

 private:
  struct LinkRecord {
    uint64_t epoch = 0;
    uint64_t serial = 0;
    uint64_t w_cycle = kNoCycle;
    uint64_t b_cycle = kNoCycle;
    Resp resp = Resp::okay;
  };
  struct ChainEntry {
    uint64_t record = 0;
    uint8_t value = 0;
  };
  // link writes of one byte in link order, after the last one known to have landed
  struct ByteHistory {
    std::vector<ChainEntry> chain;
    bool base_present = false;
    uint8_t base_value = 0;
    uint64_t base_record = 0;
  };
  using LineWriters = std::array<uint64_t, kMemBeatBytes>;
  using Levels = std::vector<std::pair<uint64_t, bool>>;

  static bool level_at(const Levels& history, uint64_t cycle, bool initial);
  static void prune_levels(Levels& history, uint64_t cycle, bool& initial);

  void fail(uint64_t cycle, const std::string& what);
  std::string describe(const MirrorWrite& write) const;
  MirrorWrite* find(uint64_t index);
  bool byte_of(const MirrorWrite& write, uint64_t addr, uint8_t& value) const;
  void check_reset(uint64_t cycle, const char* what);

  void catch_up(uint64_t cycle, bool own_events);
  void step(uint64_t cycle);
  void expire(uint64_t cycle, std::array<bool, kMirrorIds>& expired);
  void match_link(uint64_t cycle, bool& link_err, std::array<bool, kMirrorIds>& matched);
  void fail_waiting(int id, uint64_t cycle, uint64_t& count);
  void bridge_b(const BEvent& event, bool& missed);
  void check_bridge_b_due(uint64_t cycle, bool handshake);
  Resp predict_resp(const MirrorWrite& write, bool& missed) const;
  void leave(MirrorWrite& write, uint64_t cycle, MirrorState after_break);
  std::vector<const MirrorWrite*> overlaps(const MirrorWrite& write, uint64_t cycle) const;
  void stage2_hold(uint64_t cycle, MirrorState after_break, uint64_t table_at_start,
                   const std::array<size_t, kMirrorIds>& ring_at_start);
  void apb(const ApbEvent& event, MirrorState& next, uint32_t& cleared, bool& en_cleared);
  void read_range(const MirrorRegs& view, uint16_t addr, uint32_t& low, uint32_t& high) const;
  void drain_fabric_w();
  void drain_link_w();
  void note_locals();
  void note_partner(MirrorWrite& write);
  void check_partner(const PersistImage& partner, uint64_t cycle);

  std::vector<std::string> errors_;
  uint64_t mismatches_ = 0;
  bool strict_ = false;
  MirrorStats stats_;

  bool in_reset_ = true;
  bool started_ = false;
  uint64_t release_ = 0;
  uint64_t epoch_ = 0;
  uint64_t stepped_ = 0;

  // writes in bridge AW order, which is also the order in which they leave the check; index_base_ is the index
  // of writes_.front()
  std::deque<MirrorWrite> writes_;
  uint64_t index_base_ = 0;
  uint64_t next_index_ = 0;
  uint64_t next_bridge_w_ = 0;
  uint64_t next_leave_ = 0;
  uint64_t next_stage2_ = 0;
  uint64_t next_link_ = 0;
  uint64_t next_local_ = 0;
  uint64_t last_leave_cycle_ = 0;
  bool any_left_ = false;
  std::deque<std::pair<uint64_t, uint64_t>> leaves_;

  std::deque<MemWEvent> early_bridge_w_;
  std::deque<MemWEvent> early_fabric_w_;
  std::deque<MemWEvent> early_link_w_;
  std::deque<uint64_t> fabric_w_order_;
  std::deque<uint64_t> link_w_order_;

  // completion rings, waits and the overlap table
  std::array<std::deque<uint64_t>, kMirrorIds> ring_;
  std::array<std::deque<uint64_t>, kMirrorIds> fabric_wait_;
  std::array<std::deque<uint64_t>, kMirrorIds> link_wait_;
  std::array<std::deque<uint64_t>, kMirrorIds> link_unanswered_;
  std::array<std::deque<uint64_t>, kMirrorIds> owed_writes_;
  std::array<uint32_t, kMirrorIds> owed_{};
  std::array<uint64_t, kMirrorIds> last_bridge_b_{};
  std::unordered_map<uint64_t, std::vector<uint64_t>> table_;
  uint64_t table_count_ = 0;
  std::vector<uint64_t> freed_;

  // events waiting for the step of their cycle
  std::deque<BEvent> link_b_;
  std::deque<uint64_t> link_b_writes_;
  std::deque<BEvent> bridge_b_;
  std::deque<ApbEvent> apb_;

  // reads pass through
  std::deque<AddrEvent> reads_;
  std::deque<MemREvent> read_data_;

  // levels as reported, with the level before the oldest kept change
  Levels link_levels_;
  bool link_initial_ = true;
  Levels irq_levels_;
  bool irq_initial_ = false;
  uint64_t irq_mismatch_since_ = kNoCycle;
  uint64_t late_reported_ = kNoCycle;
  uint64_t held_reported_ = kNoCycle;

  // regs_ is updated through the step of a cycle; during_ and during_prev_ hold the flops of that cycle and the
  // one before
  MirrorRegs regs_;
  MirrorRegs during_;
  MirrorRegs during_prev_;
  std::vector<MirrorBreak> breaks_;
  std::vector<MirrorExpiry> expiries_;

  // images: last persistent writer of each local byte by line, and the link history of each partner byte
  std::unordered_map<uint64_t, LineWriters> local_last_;
  std::unordered_map<uint64_t, ByteHistory> partner_;
  std::vector<LinkRecord> link_records_;
};

std::unique_ptr<MirrorModel> make_mirror_model();

}  // namespace model
}  // namespace gdv
