#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "gdv_events.h"

namespace gdv {

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t limit) { return limit ? engine_() % limit : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  bool chance(double probability) {
    if (probability >= 1.0) return true;
    if (probability <= 0.0) return false;
    return static_cast<double>(engine_() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

// pins of one AXI port, 256-bit data
struct AxiRequestPins {
  bool aw_valid = false;
  uint32_t aw_id = 0;
  uint64_t aw_addr = 0;
  uint8_t aw_len = 0;
  uint8_t aw_size = 0;
  uint8_t aw_burst = 0;
  uint8_t aw_user = 0;
  bool w_valid = false;
  std::array<uint8_t, kHostBeatBytes> w_data{};
  uint32_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_id = 0;
  uint64_t ar_addr = 0;
  uint8_t ar_len = 0;
  uint8_t ar_size = 0;
  uint8_t ar_burst = 0;
  uint8_t ar_user = 0;
  bool r_ready = false;
};

struct AxiResponsePins {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0;
  uint8_t b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_id = 0;
  std::array<uint8_t, kHostBeatBytes> r_data{};
  uint8_t r_resp = 0;
  bool r_last = false;
};

struct AxiOp {
  bool write = false;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 5;
  uint8_t burst = 1;
  uint8_t user = 0;
  std::vector<uint8_t> data;
  std::vector<uint32_t> strb;

  // filled in by the agent
  bool accepted = false;
  uint64_t accept_cycle = 0;
  uint64_t order = 0;
  int beats_sent = 0;
  int beats_received = 0;
  bool done = false;
  uint64_t done_cycle = 0;
  uint64_t first_response_cycle = 0;
  Resp bresp = Resp::okay;
  std::vector<uint8_t> rdata;
  std::vector<Resp> rresp;

  // scoreboard bookkeeping
  int64_t record = -1;
  bool link_cut = false;
  bool cut_short = false;
  int window = -1;
  // accepted before WIN_CLR_EN of its window, so its lookup may still end in a miss
  bool may_miss = false;
  bool late_miss = false;
};
using OpPtr = std::shared_ptr<AxiOp>;

OpPtr make_write(uint32_t id, uint64_t addr, const std::vector<uint8_t>& bytes, uint8_t user);
OpPtr make_read(uint32_t id, uint64_t addr, int bytes, uint8_t user);

// AXI master with 256-bit data: host models and the firmware model
class AxiMaster {
 public:
  AxiMaster(std::string name, uint64_t seed) : name_(std::move(name)), random_(seed) {}

  void submit(const OpPtr& op) { pending_.push_back(op); }
  void reset();
  void drive(AxiRequestPins& pins);
  void observe(const AxiResponsePins& pins, uint64_t cycle);
  bool idle() const;
  size_t outstanding() const;
  std::string describe() const;
  bool mid_burst() const { return !w_beats_.empty() && w_beats_.front().index > 0; }
  // write whose W burst has started and not ended, or null
  OpPtr burst_in_progress() const { return mid_burst() ? w_beats_.front().op : nullptr; }
  template <typename Visit>
  void for_each_in_flight(Visit visit) const {
    for (const auto* queues : {&wait_b_, &wait_r_}) {
      for (const auto& entry : *queues) {
        for (const OpPtr& op : entry.second) visit(op);
      }
    }
  }
  const std::string& error() const { return error_; }

  double address_gap = 0.0;
  double w_gap = 0.0;
  double b_ready = 1.0;
  double r_ready = 1.0;
  bool w_leads_aw = true;
  // a read right behind a write is presented with it, so both can be handshaken in one cycle
  bool pair_address = false;
  size_t max_outstanding = 1024;

  std::function<void(const OpPtr&)> on_accept;
  std::function<void(const OpPtr&)> on_done;

 private:
  void fail(const std::string& what);

  std::string name_;
  Random random_;
  std::string error_;
  std::deque<OpPtr> pending_;
  struct Beat {
    OpPtr op;
    int index;
  };
  std::deque<Beat> w_beats_;
  std::map<uint32_t, std::deque<OpPtr>> wait_b_;
  std::map<uint32_t, std::deque<OpPtr>> wait_r_;
  size_t in_flight_ = 0;
  uint64_t order_ = 0;
  bool aw_valid_ = false;
  bool ar_valid_ = false;
  bool w_valid_ = false;
  bool b_ready_ = false;
  bool r_ready_ = false;
};

// sparse byte memory with a generated background
class ByteMemory {
 public:
  explicit ByteMemory(std::function<uint8_t(uint64_t)> background) : background_(std::move(background)) {}
  uint8_t read(uint64_t addr) const {
    auto found = bytes_.find(addr);
    return found == bytes_.end() ? background_(addr) : found->second;
  }
  void write(uint64_t addr, uint8_t value) { bytes_[addr] = value; }
  void clear() { bytes_.clear(); }

 private:
  std::function<uint8_t(uint64_t)> background_;
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

// a write as it landed in a responder
struct LandedWrite {
  int host = -1;
  uint64_t serial = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 0;
  uint64_t aw_cycle = 0;
  uint64_t last_cycle = 0;
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  Resp resp = Resp::okay;
};

// AXI slave with 256-bit data on a host master port: host memory for records, messages and outbound traffic
class HostMemory {
 public:
  HostMemory(int host, uint64_t seed)
      : host_(host), random_(seed), memory_([host](uint64_t addr) { return host_initial_byte(host, addr); }) {}

  void reset();
  void drive(AxiResponsePins& pins, uint64_t cycle);
  void observe(const AxiRequestPins& pins, uint64_t cycle);
  bool idle() const;
  const std::string& error() const { return error_; }
  ByteMemory& memory() { return memory_; }

  double aw_ready = 1.0;
  double w_ready = 1.0;
  double ar_ready = 1.0;
  uint64_t b_delay_min = 1;
  uint64_t b_delay_max = 4;
  uint64_t r_delay_min = 2;
  uint64_t r_delay_max = 10;
  double b_error = 0.0;
  double r_error = 0.0;

  std::function<void(const LandedWrite&)> on_write;

 private:
  void fail(const std::string& what);

  int host_;
  Random random_;
  ByteMemory memory_;
  std::string error_;
  std::deque<LandedWrite> aw_queue_;
  struct WBeat {
    std::array<uint8_t, kHostBeatBytes> data;
    uint32_t strb;
    bool last;
  };
  std::deque<WBeat> w_queue_;
  int beat_in_burst_ = 0;
  struct PendingB {
    uint64_t due;
    uint32_t id;
    Resp resp;
  };
  std::deque<PendingB> b_queue_;
  struct PendingR {
    uint64_t due;
    uint32_t id;
    uint64_t addr;
    int beats;
    int sent;
    Resp resp;
  };
  std::deque<PendingR> r_queue_;
  uint64_t write_serial_ = 0;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  bool b_valid_ = false;
  bool r_valid_ = false;
};

// APB4 requester
struct ApbPins {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct ApbOp {
  uint16_t addr = 0;
  bool write = false;
  uint32_t wdata = 0;
  uint8_t strb = 0xF;
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;
};
using ApbOpPtr = std::shared_ptr<ApbOp>;

class ApbMaster {
 public:
  explicit ApbMaster(uint64_t seed) : random_(seed) {}
  void submit(const ApbOpPtr& op) { queue_.push_back(op); }
  void reset();
  void drive(ApbPins& pins);
  // returns the completed transfer, if any
  ApbOpPtr observe(bool pready, uint32_t prdata, bool pslverr);
  bool idle() const { return queue_.empty() && !active_; }

  double gap = 0.0;
  uint64_t max_wait = 64;
  std::string error;

 private:
  Random random_;
  std::deque<ApbOpPtr> queue_;
  ApbOpPtr active_;
  bool access_ = false;
  uint64_t waited_ = 0;
};

}  // namespace gdv
