#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "gdv_events.h"

namespace gdv {
namespace model {

constexpr uint64_t kNever = ~uint64_t{0};
constexpr int kWindows = 16;
constexpr int kGroups = 4;
constexpr int kVectors = 8;
constexpr int kScratchpads = 16;
constexpr int kFaultDepth = 16;
constexpr int kOutWindows = 8;
constexpr int kRdSlots = 64;
constexpr int kVectorDoorbell = 4;
constexpr int kVectorFault = 5;
constexpr uint32_t kBlockId = 0x47440100u;
constexpr uint32_t kRecordId = 0x100;
constexpr uint32_t kMessageId = 0x101;

// lookup ends this many cycles after the address handshake unless a full stream holds it, one more for a read
// handshaken in the cycle of an AW
constexpr uint64_t kLookupCycles = 2;

// counts may trail their events by kSettleCycles; kHorizonSlack is the model's own allowance for a register
// write to land after a later request of its host was seen past the ordering point
constexpr uint64_t kSettleCycles = 8;
constexpr uint64_t kHorizonSlack = 4;

enum class Fault : uint8_t { none = 0, miss = 1, perm = 2, burst = 3, reg = 4 };
enum class Kind : uint8_t { reg, fault, mem };

struct WinCfg {
  uint64_t base = 0;
  uint32_t size = 12;
  uint64_t xlat = 0;
  uint32_t attr = 0;
  bool en = false;
};
using WinTable = std::array<WinCfg, kWindows>;

struct OutWinCfg {
  uint64_t base = 0;
  uint32_t size = 12;
  uint64_t xlat = 0;
  bool en = false;
};

struct Lookup {
  Kind kind = Kind::fault;
  Fault cause = Fault::none;
  int window = -1;
  uint64_t mem = 0;
  int group = 0;
  bool persistent = false;

  bool operator==(const Lookup& other) const {
    return kind == other.kind && cause == other.cause && window == other.window && mem == other.mem &&
           group == other.group && persistent == other.persistent;
  }
};

// one timed effect on a register cell: it takes effect at some cycle in [lo, hi]
struct CellEvent {
  uint64_t lo = 0;
  uint64_t hi = 0;
  int source = -1;  // host 0-3, 4 APB, 5 the bridge itself, -1 reset
  uint64_t order = 0;
  uint32_t value = 0;
  int host = -1;
  uint64_t stream = 0;
  bool peer_visible = false;
  bool flush_path = false;
  bool optional = false;
};

// a register or one bit of a register, as a history of timed effects
struct Cell {
  std::vector<CellEvent> events;

  void reset(uint64_t cycle, uint32_t value) {
    events.clear();
    CellEvent event;
    event.lo = cycle;
    event.hi = cycle;
    event.value = value;
    events.push_back(event);
  }
  uint32_t last() const { return events.empty() ? 0 : events.back().value; }
};

struct Request;

struct Segment {
  uint64_t id = 0;
  int host = 0;
  uint64_t request = 0;
  uint64_t stream = 0;
  bool write = true;
  uint64_t first = 0;
  uint64_t end = 0;
  uint64_t row_addr = 0;
  int rows = 0;
  int window = -1;
  int group = 0;
  bool persistent = false;
  int64_t flush = -1;
  uint64_t lookup_cycle = 0;

  // write
  std::vector<uint8_t> data;
  std::vector<uint8_t> strobe;
  uint64_t last_w_cycle = 0;
  bool issued = false;
  bool dropped = false;
  uint64_t aw_cycle = kNever;
  uint64_t aw_serial = 0;
  int rows_written = 0;
  uint64_t b_cycle = kNever;
  Resp b_resp = Resp::okay;

  // read
  bool ar_seen = false;
  uint64_t ar_cycle = kNever;
  uint32_t tracker = 0;
  int rows_read = 0;
  std::vector<uint8_t> rdata;
  std::vector<Resp> rresp;
  uint64_t done_cycle = kNever;
  int host_beats = 0;
};

struct Request {
  uint64_t id = 0;
  int host = 0;
  uint64_t stream = 0;
  bool write = true;
  AddrEvent ev;
  bool link_down = false;
  uint64_t lookup_end = 0;
  uint64_t fault_cycle = kNever;
  std::vector<Lookup> candidates;
  bool resolved = false;
  Lookup look;

  // write
  int beats_seen = 0;
  std::vector<uint8_t> data;
  std::vector<uint8_t> strobe;
  uint64_t last_w_cycle = kNever;
  bool complete = false;
  bool dropped = false;
  Resp b_resp = Resp::okay;
  bool b_done = false;
  std::vector<uint64_t> segments;
  uint32_t offset = 0;
  uint32_t wdata = 0;

  // read
  int beats_returned = 0;
};

struct Flush {
  uint64_t index = 0;
  uint64_t stream = 0;
  uint64_t handshake = 0;
  uint16_t seq = 0;
  uint16_t tag = 0;
  bool sync = false;
  uint64_t request = 0;
  uint64_t accept_cycle = 0;
  bool stale = false;
  std::vector<uint64_t> writes;
  bool epoch_error = false;
  uint64_t ready = 0;  // earliest cycle it can complete
  bool writes_open = true;
  uint64_t observed = kNever;  // latest cycle it completed by
  bool reported = false;
  uint8_t status = 0;
  bool snapshot_checked = false;
};

struct Clear {
  uint64_t stream = 0;
  uint64_t lo = 0;
  uint64_t flush_index = 0;
};

struct ErrorEvent {
  uint64_t lo = 0;
  uint64_t hi = 0;
};

struct Group {
  std::vector<Flush> flushes;
  uint64_t first_open = 0;
  std::vector<uint64_t> open_writes;
  std::vector<ErrorEvent> errors;
  std::vector<Clear> clears;
  Cell record_lo;
  Cell record_hi;
  Cell coalesce;
  int64_t last_record = -1;
};

struct Obligation {
  uint64_t first = kNever;
  uint64_t count = 0;
  bool definite = false;
};

struct FaultQueueState {
  std::deque<std::array<uint32_t, 4>> records;
  uint64_t pops = 0;
  uint64_t cycle = 0;
};

struct HostState {
  bool link_up = true;
  std::vector<std::pair<uint64_t, uint64_t>> down;  // fall and rise cycles
  uint64_t next_stream = 0;
  uint64_t last_aw_cycle = kNever;
  std::deque<uint64_t> aw_waiting_w;
  std::deque<WideWEvent> early_w;
  std::deque<uint64_t> b_order;
  std::deque<uint64_t> reads;
  uint64_t r_held_fall = kNever;  // fall whose first R beat has been seen
  std::deque<uint64_t> mem_writes;
  std::deque<uint64_t> mem_outstanding;
  std::vector<uint64_t> write_segments;

  // (stream, cycle) of requests seen past the ordering point, all and register reads only
  std::vector<std::pair<uint64_t, uint64_t>> horizon;
  std::vector<std::pair<uint64_t, uint64_t>> reg_horizon;
  std::vector<std::pair<uint64_t, uint64_t>> peer_writes;
  std::array<Group, kGroups> groups;

  // registers
  std::array<Cell, 32> db;
  std::array<Cell, 32> db_mask;
  std::array<Cell, kVectors> msix_addr_lo;
  std::array<Cell, kVectors> msix_addr_hi;
  std::array<Cell, kVectors> msix_data;
  std::array<Cell, kVectors> msix_mask;
  std::array<Cell, kVectors> pba;
  Cell mem_err;
  Cell fault_ovf;
  std::array<Obligation, kVectors> obligations;
  std::vector<FaultQueueState> fault_history;
  FaultQueueState fault_queue;
  std::vector<std::pair<uint64_t, uint64_t>> fault_pops;
  std::vector<uint64_t> fault_cycles;
  // faults of requests that may still have been in their lookup at a fall, so FAULT_CNT may or may not count them
  std::vector<uint64_t> fault_maybe_cycles;
  std::vector<uint64_t> fault_drop_cycles;
  std::vector<uint64_t> mem_err_cycles;
  std::vector<std::pair<uint64_t, WinTable>> windows;
  std::array<std::vector<uint64_t>, kWindows> busy;

  // outbound master, kind 0 record, 1 message, 2 firmware, and the cycle of the last AW and AR handshake
  std::deque<std::pair<AddrEvent, int>> out_aw;
  uint64_t out_aw_last = kNever;
  uint64_t out_ar_last = kNever;
  std::deque<uint64_t> out_fw_w;
  std::deque<WideWEvent> out_early_w;
};

struct FwBurst {
  uint64_t id = 0;
  bool write = true;
  AddrEvent ev;
  int host = -1;
  int window = -1;
  uint64_t host_addr = 0;
  bool refused = false;
  bool forwarded = false;
  int beats_in = 0;
  int beats_out = 0;
  std::vector<WideWEvent> w;
  bool complete = false;
  Resp resp = Resp::okay;
  bool resp_known = false;
  int beats_returned = 0;
  std::vector<WideREvent> r;
  bool done = false;
};

// sequencer registers as they stand during one cycle
struct DrainRegs {
  uint32_t ctrl = 0;
  uint32_t status = 0;
  uint32_t irq_enable = 0;
  uint32_t filter = 16;
  uint32_t limit = 0x100000;
  uint32_t log_limit = 0x100000;
  uint32_t addr_lo = 0;
  uint32_t addr_hi = 0;
  uint32_t log_id = 0;
  uint16_t count = 0;
  uint32_t ack_time = 0;
  uint32_t done_time = 0;
  uint16_t glitches = 0;
  int state = 0;
  bool request = false;
  bool done = false;
  bool ok = false;
  bool irq = false;
  bool sync_first = false;
  bool synced = false;
  bool filtered = false;
  uint32_t run = 0;
  bool cause_power = false;
  bool cause_start = false;
  bool clean = false;
};

// one drain from its trigger to its release
struct Drain {
  uint64_t number = 0;
  uint64_t trigger = 0;
  uint64_t t0 = 0;
  bool log_enable = false;
  uint32_t limit = 0;
  uint32_t log_limit = 0;
  uint64_t log_addr = 0;
  uint32_t log_id = 0;
  uint16_t count = 0;
  uint64_t quiesce_end = kNever;
  bool clean = false;
  uint32_t ack_time = 0;
  uint32_t quiesce_time = 0;
  uint64_t gather_start = kNever;
  bool log_cause_power = false;
  bool log_cause_start = false;
  uint64_t log_start = kNever;
  int burst = -1;
  bool log_okay = false;
  uint64_t done_start = kNever;
  // drain_ok as predicted: 0, 1, or 2 when either value is allowed
  int ok = 0;
  uint64_t ack_rise = kNever;
  std::array<uint64_t, kHosts> streams{};
};

// the log burst of one drain
struct DrainBurst {
  uint64_t drain = 0;
  uint64_t log_start = 0;
  uint32_t log_limit = 0;
  uint64_t addr = 0;
  uint32_t id = 0;
  uint64_t aw_cycle = kNever;
  int beats = 0;
  uint64_t w_cycle = kNever;
  uint64_t b_cycle = kNever;
  std::array<uint8_t, 128> data{};
};

struct Version {
  uint8_t value = 0;
  uint64_t w_cycle = 0;
  uint64_t segment = 0;
  int host = 0;
  uint64_t stream = 0;
};

class ReferenceModel : public Observer {
 public:
  ReferenceModel();

  void on_reset(const ResetEvent&) override;
  void on_link(const LinkEvent&) override;
  void on_apb(const ApbEvent&) override;

  void on_host_in_aw(const AddrEvent&) override;
  void on_host_in_w(const WideWEvent&) override;
  void on_host_in_b(const BEvent&) override;
  void on_host_in_ar(const AddrEvent&) override;
  void on_host_in_r(const WideREvent&) override;

  void on_host_out_aw(const AddrEvent&) override;
  void on_host_out_w(const WideWEvent&) override;
  void on_host_out_b(const BEvent&) override;
  void on_host_out_ar(const AddrEvent&) override;
  void on_host_out_r(const WideREvent&) override;

  void on_mem_aw(const AddrEvent&) override;
  void on_mem_w(const MemWEvent&) override;
  void on_mem_b(const BEvent&) override;
  void on_mem_ar(const AddrEvent&) override;
  void on_mem_r(const MemREvent&) override;

  void on_fw_aw(const AddrEvent&) override;
  void on_fw_w(const WideWEvent&) override;
  void on_fw_b(const BEvent&) override;
  void on_fw_ar(const AddrEvent&) override;
  void on_fw_r(const WideREvent&) override;

  void on_drain_apb(const ApbEvent&) override;
  void on_power(const PowerEvent&) override;
  void on_quiesce_req(const LevelEvent&) override;
  void on_quiesce_ack(const LevelEvent&) override;
  void on_log_aw(const AddrEvent&) override;
  void on_log_w(const MemWEvent&) override;
  void on_log_b(const BEvent&) override;
  void on_drain_done(const LevelEvent&) override;
  void on_drain_ok(const LevelEvent&) override;
  void on_drain_irq(const LevelEvent&) override;

  void on_snapshot(const SnapshotEvent&) override;
  void on_end(uint64_t cycle) override;

  std::string first_error() const override { return errors_.empty() ? std::string() : errors_.front(); }
  const std::vector<std::string>& errors() const { return errors_; }
  uint64_t mismatch_count() const { return mismatches_; }

  struct Checked {
    uint64_t host_b = 0;
    uint64_t host_r = 0;
    uint64_t mem_aw = 0;
    uint64_t mem_ar = 0;
    uint64_t records = 0;
    uint64_t messages = 0;
    uint64_t syncs = 0;
    uint64_t register_reads = 0;
    uint64_t apb = 0;
    uint64_t snapshot_writes = 0;
    uint64_t fw = 0;
    uint64_t drain_apb = 0;
    uint64_t drains = 0;
    uint64_t drain_logs = 0;
  };
  const Checked& checked() const { return checked_; }

 private:
  void fail(uint64_t cycle, const std::string& what);
  void advance(uint64_t cycle);

  void reset_all(uint64_t cycle);
  bool link_down_at(int host, uint64_t cycle) const;
  uint64_t fall_after(int host, uint64_t cycle) const;
  void link_fall(int host, uint64_t cycle);
  void reset_host_registers(int host, uint64_t cycle);

  Lookup classify(int host, const AddrEvent& ev, bool write, const WinTable& table) const;
  void lookup_candidates(Request& request);
  void resolve(Request& request, int prefer);
  const WinTable& windows_at(int host, uint64_t cycle) const;
  void build_segments(Request& request);
  bool late_miss_possible(const Request& request, uint64_t by, Lookup& look) const;
  void late_miss(Request& request, const Lookup& look, uint64_t cycle);
  bool register_defined(uint32_t offset) const;

  void write_complete(Request& request, uint64_t cycle);
  void attach_w(int host, const WideWEvent& ev);
  Request* request(uint64_t id);
  void check_read_beat(Request& request, const WideREvent& ev);
  void check_mem_read_beat(Request& request, const WideREvent& ev, int beat);
  void check_register_read(Request& request, const WideREvent& ev);
  void finish_request(Request& request);

  std::vector<uint8_t> allowed_bytes(int host, uint64_t stream, uint64_t addr, uint64_t from, uint64_t to) const;
  void retire_segment(Segment& segment, uint64_t cycle, Resp resp);
  uint64_t oldest_open_read() const;
  void mem_w_row(const MemWEvent& ev);
  void prune_busy(int host, int window);
  uint64_t earlier_writes_retired(int host, uint64_t stream) const;
  uint64_t horizon_after(int host, uint64_t stream, bool registers_only) const;
  void note_horizon(int host, uint64_t stream, uint64_t cycle, bool register_read);

  void add_flush(Request& request, int group, uint16_t tag, bool sync, uint64_t cycle);
  void assign_epoch(Segment& segment);
  void update_flush_ready(int host, int group);
  std::set<uint8_t> flush_status(int host, int group, const Flush& flush, uint64_t by) const;
  void check_record(int host, const AddrEvent& aw, const WideWEvent& w);
  void check_message(int host, const AddrEvent& aw, const WideWEvent& w);
  void flush_reported(int host, int group, Flush& flush, uint64_t cycle, uint8_t status);
  void add_obligation(int host, int vector, uint64_t cycle, bool definite);
  std::set<uint32_t> grp_err_values(int host, int group, uint64_t from, uint64_t to) const;
  uint64_t clear_record_hi(int host, const Clear& clear) const;
  bool clear_applied_by(int host, int group, const Clear& clear, uint64_t cycle) const;
  uint64_t effective_clear_lo(int host, int group, size_t latest) const;
  bool grp_seq_ok(int host, int group, const Request& request, uint32_t value, uint64_t from, uint64_t to,
                  std::string& expected) const;

  void host_register_write(Request& request, uint64_t cycle);
  bool cell_allows(const Cell& cell, uint32_t value, uint64_t from, uint64_t to, int reader,
                   uint64_t reader_stream) const;
  std::vector<uint32_t> cell_values(const Cell& cell, uint64_t from, uint64_t to, int reader,
                                    uint64_t reader_stream) const;
  bool bits_allow(const std::array<Cell, 32>& cells, uint32_t value, uint64_t from, uint64_t to, int reader,
                  uint64_t reader_stream, int count = 32) const;
  void cell_write(Cell& cell, const Request& request, uint64_t cycle, uint32_t value, bool peer_visible,
                  bool flush_path);
  void cell_hw(Cell& cell, uint64_t lo, uint64_t hi, uint32_t value);
  CellEvent refine(const CellEvent& event) const;
  void fault_push(int host, const Request& request, uint64_t cycle);
  void fault_pop(int host, uint64_t stream, uint64_t cycle);
  bool fault_read_ok(int host, const Request& request, uint32_t value, uint64_t from, uint64_t to,
                     std::string& expected) const;
  void doorbell_set(int target, int source, uint32_t bits, const Request& request, uint64_t cycle);
  void doorbell_mask_clear(int host, uint32_t bits, const Request& request, uint64_t cycle);

  void apb_write(const ApbEvent& ev);
  void apb_read(const ApbEvent& ev);
  bool window_busy_possible(int host, int window, uint64_t cycle, bool& definite) const;

  void fw_request(const AddrEvent& ev, bool write);
  void fw_w_beat(const WideWEvent& ev);
  void out_w_beat(const WideWEvent& ev);
  void drain_out_w(int host);

  std::string where(int host, const Request& request) const;

  void drain_reset(uint64_t cycle, bool asserted);
  void drain_advance(uint64_t cycle);
  void drain_step(uint64_t cycle);
  void shift_levels(bool ack, bool request);
  void drain_trigger(uint64_t cycle, bool power, bool start, DrainRegs& next);
  void enter_done(Drain& drain, uint64_t cycle, DrainRegs& next);
  uint64_t burst_offer(size_t index, uint64_t now) const;
  bool burst_withdrawn(size_t index, uint64_t now) const;
  void drain_apb_access(const ApbEvent& ev, bool trigger, DrainRegs& next, bool& start, bool& releasing,
                        uint32_t& cleared);
  uint32_t drain_register(const DrainRegs& regs, uint16_t addr, bool ack) const;
  void check_drain_read(const ApbEvent& ev);
  void check_drain_level(uint64_t cycle, int signal, const char* name, bool seen, bool expected);
  void check_refused(const AddrEvent& ev, const char* channel);
  uint64_t segment_drop(const Segment& segment) const;
  void quiescence(uint64_t point, uint64_t& lo, uint64_t& hi, std::string& holder) const;
  void check_ack_rise(uint64_t cycle);
  void check_ack_deadline(uint64_t cycle);
  bool entry_exact(const Drain& drain, uint64_t from) const;
  std::set<bool> error_pending_values(int host, int group, uint64_t from, uint64_t to, uint64_t completed) const;
  std::string check_entry(const Drain& drain, int host, int group, uint64_t from, uint64_t to, uint32_t seq,
                          bool last_error, bool error_pending) const;
  std::string check_host_entry(const Drain& drain, int host, uint64_t from, uint64_t to, uint32_t trackers,
                               bool busy) const;
  void check_log(DrainBurst& burst);
  int predict_ok(const Drain& drain) const;

  std::vector<std::string> errors_;
  uint64_t mismatches_ = 0;
  bool verbose_ = false;
  Checked checked_;
  uint64_t now_ = 0;
  bool in_reset_ = true;
  uint64_t reset_release_ = 0;

  uint64_t next_request_ = 1;
  uint64_t next_segment_ = 1;
  std::unordered_map<uint64_t, Request> requests_;
  std::unordered_map<uint64_t, Segment> segments_;
  std::array<HostState, kHosts> hosts_;
  std::deque<uint64_t> pending_lookup_;

  // memory port
  std::deque<uint64_t> mem_w_order_;
  std::deque<MemWEvent> mem_early_w_;
  std::unordered_map<uint32_t, uint64_t> mem_read_tracker_;
  std::unordered_map<uint64_t, std::array<std::vector<Version>, 64>> memory_;
  std::unordered_map<uint64_t, uint64_t> serial_segment_;

  // shared registers
  std::array<Cell, kScratchpads> spad_;
  std::array<uint32_t, kHosts> drr_weight_{};
  bool out_miss_ = false;
  uint64_t out_miss_addr_ = 0;
  uint64_t out_miss_cycle_ = 0;
  bool out_miss_read_ = false;
  std::array<std::array<OutWinCfg, kOutWindows>, kHosts> out_windows_{};
  std::array<uint8_t, kHosts> out_fault_{};
  std::array<std::vector<std::pair<uint64_t, uint8_t>>, kHosts> out_disable_;

  // firmware
  uint64_t next_fw_ = 1;
  std::map<uint64_t, FwBurst> fw_;
  std::deque<uint64_t> fw_w_order_;
  std::deque<WideWEvent> fw_early_w_;
  std::deque<uint64_t> fw_b_order_;
  std::deque<uint64_t> fw_r_order_;

  // successes not yet checked against a snapshot: host, group, flush index
  std::vector<std::pair<int, std::pair<int, uint64_t>>> success_unchecked_;

  // drain sequencer: registers of the cycle being stepped and of the one before, and observed levels
  DrainRegs drain_regs_;
  DrainRegs drain_prev_;
  uint64_t drain_next_cycle_ = 0;
  uint64_t drain_active_ = kNever;
  uint64_t drain_release_cycle_ = kNever;
  bool drain_in_reset_ = true;
  bool drain_frozen_ = false;
  bool power_low_ = false;
  bool ack_before_ = false;
  std::array<bool, 2> request_history_{};
  uint32_t level_mismatch_ = 0;
  std::deque<ApbEvent> drain_apb_queue_;
  std::deque<BEvent> log_b_queue_;
  bool seen_request_ = false;
  bool seen_ack_ = false;
  bool seen_done_ = false;
  bool seen_ok_ = false;
  bool seen_irq_ = false;
  std::vector<Drain> drains_;
  std::vector<DrainBurst> bursts_;

  // quiesce as the bridge sees it: first cycle of the request and of its fall, first cycle of the acknowledge
  bool request_high_ = false;
  uint64_t request_rise_ = kNever;
  uint64_t ack_rise_ = kNever;
  uint64_t ack_deadline_ = kNever;
  uint64_t ack_checked_ = 0;
};

}  // namespace model
}  // namespace gdv
