#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "gdv_agents.h"
#include "gdv_events.h"
#include "gdv_fabric.h"
#include "gdv_link.h"
#include "gdv_scoreboard.h"

class VerilatedContext;
class Vgdv_tb_top;

namespace gdv {

// valid held until ready, payload stable while held
class ChannelRule {
 public:
  void check(bool valid, bool ready, const uint64_t* payload, int words, uint64_t cycle, const std::string& name,
             std::string& error);
  void reset() { waiting_ = false; }

 private:
  bool waiting_ = false;
  std::array<uint64_t, 12> held_{};
};

struct WindowSetup {
  uint64_t base = 0;
  int size_log2 = 20;
  uint64_t xlat = 0;
  bool read = true;
  bool write = true;
  bool persistent = true;
  int group = 0;
  int bar = 2;
};

// power supply on pwr_fail_n. The pin changes between clock edges, and the warning of cycle c is the level that
// the rising edge ending cycle c samples.
class PowerSupply {
 public:
  // warning at the edges of cycles first to first + cycles - 1. A length of 0 is a glitch that starts and ends
  // between two edges, so no edge samples it.
  void pulse(uint64_t first, uint64_t cycles);
  // warning from cycle first on, until a restore
  void fail(uint64_t first);
  // no warning from cycle first on
  void restore(uint64_t first);
  bool failing(uint64_t cycle) const;
  bool glitch(uint64_t cycle) const;

 private:
  std::vector<std::pair<uint64_t, uint64_t>> spans_;
  std::vector<uint64_t> glitches_;
};

// power controller on drain_done and drain_ok
class PowerController {
 public:
  void reset();
  void observe(bool done, bool ok, uint64_t cycle);
  const std::string& error() const { return error_; }

  bool done = false;
  bool ok = false;
  // rises of drain_done since reset, and the first cycle and drain_ok of the last one
  uint64_t drains = 0;
  uint64_t done_cycle = 0;
  bool ok_at_done = false;
  uint64_t done_fall = 0;

 private:
  std::string error_;
};

// what the monitor saw of the last drain, cycles as in the observer events
struct DrainTrace {
  uint64_t requests = 0;
  uint64_t request_rise = 0;
  uint64_t request_fall = 0;
  uint64_t ack_rise = 0;
  uint64_t ack_fall = 0;
  bool ack_seen = false;
  uint64_t log_offer = 0;
  // log bursts at their last W beat and at their B, since reset
  std::vector<MemWrite> log_writes;
  std::vector<MemWrite> log_responses;
  uint64_t irq_rises = 0;
  uint64_t irq_rise = 0;
  uint64_t irq_fall = 0;

  void clear() { *this = DrainTrace{}; }
};

// sequencer settings written by drain_configure
struct DrainSetup {
  uint32_t log_id = 0x5EC0001u;
  uint64_t log_addr = 0xC00000001000ull;
  uint32_t drain_limit = 0x100000;
  uint32_t log_limit = 0x100000;
  uint32_t filter = 16;
  bool power_fail = true;
  bool log = true;
  uint32_t irq_enable = 0;
};

// the 128-byte drain log as 32 words, beat 0 in words 0-15
using DrainLog = std::array<uint32_t, 32>;

// writes and reads that the bridge issued on its memory port, completed with the response that the bridge got
class BridgeMemoryMonitor {
 public:
  void reset();
  void observe(const MemRequestPins& request, const MemResponsePins& response, uint64_t cycle);
  bool idle() const;
  const std::string& error() const { return error_; }
  size_t writes_waiting_for_b() const;

  std::function<void(const MemWrite&)> on_write;
  std::function<void(const MemWrite&)> on_b;
  std::function<void(const MemRead&)> on_read;

 private:
  std::deque<MemWrite> aw_queue_;
  std::map<uint32_t, std::deque<MemWrite>> b_wait_;
  std::deque<MemWEvent> w_queue_;
  uint64_t serial_ = 0;
  uint64_t read_serial_ = 0;
  std::string error_;
};

// address plan shared by the tests
uint64_t window_base(int host, int window);
uint64_t window_xlat(int host, int window);
uint64_t record_address(int host, int group);
uint64_t msix_address(int host, int vector);
uint32_t msix_data(int host, int vector);

class Env {
 public:
  Env(uint64_t seed, int argc, char** argv);
  ~Env();

  // clock
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout);
  uint64_t cycle() const { return cycle_; }

  // reset and link
  void start(uint64_t reset_cycles = 8);
  void assert_reset();
  void release_reset();
  void set_link(int host, bool up);

  // firmware
  ApbOpPtr apb(uint16_t addr, bool write, uint32_t data);
  void apb_write(uint16_t addr, uint32_t data);
  uint32_t apb_read(uint16_t addr);
  void map_window(int host, int window, const WindowSetup& setup);

  // drain sequencer
  ApbOpPtr drain_apb_op(uint8_t addr, bool write, uint32_t data);
  void drain_write(uint8_t addr, uint32_t data);
  uint32_t drain_read(uint8_t addr);
  void drain_configure(const DrainSetup& setup);
  ApbOpPtr drain_command(uint32_t command);
  bool wait_drain_done(uint64_t timeout = 100000);
  bool wait_drain_idle(uint64_t timeout = 2000);
  DrainLog read_drain_log(uint64_t addr);
  DrainLog snapshot_drain_log(uint64_t addr) const;
  void power_pulse(uint64_t cycles, uint64_t delay = 0) { power.pulse(cycle_ + delay, cycles); }
  void power_fail() { power.fail(cycle_); }
  void power_restore() { power.restore(cycle_); }
  bool quiesce_request() const { return drain_request_; }
  bool quiesce_ack() const { return drain_ack_; }
  bool drain_irq() const { return drain_irq_; }

  // mirroring engine and its link
  ApbOpPtr mirror_apb_op(uint8_t addr, bool write, uint32_t data);
  void mirror_write(uint8_t addr, uint32_t data);
  uint32_t mirror_read(uint8_t addr);
  void set_mirror_link(bool up) { link->set_link_up(up); }
  bool mirror_irq() const { return mirror_irq_; }
  const PersistImage& partner_image() const { return link->image(); }

  // hosts
  OpPtr host_write(int host, uint32_t id, uint64_t addr, const std::vector<uint8_t>& bytes, uint8_t bar = 2);
  OpPtr host_read(int host, uint32_t id, uint64_t addr, int bytes, uint8_t bar = 2);
  OpPtr reg_write(int host, uint32_t offset, uint32_t value, uint32_t id = 0x40);
  OpPtr reg_read(int host, uint32_t offset, uint32_t id = 0x41);
  uint32_t reg_read_wait(int host, uint32_t offset);
  bool wait_op(const OpPtr& op, uint64_t timeout = 20000);
  void setup_group(int host, int group, uint16_t coalesce, bool unmask = true);
  static uint32_t read_word(const OpPtr& op);

  // end of test: drain, final access per host, idle ports
  bool finish(uint64_t timeout = 50000);
  bool idle() const;

  // first failure from any checker, the model included
  std::string error() const;
  // another model on every event, its first error and end checks taken as the reference model's
  void attach_model(Observer* model);
  void fail(const std::string& what) {
    if (error_.empty()) error_ = what;
  }

  std::array<std::unique_ptr<AxiMaster>, kHosts> host;
  std::array<std::unique_ptr<HostMemory>, kHosts> host_memory;
  std::unique_ptr<Fabric> fabric;
  std::unique_ptr<ApbMaster> firmware_apb;
  std::unique_ptr<AxiMaster> firmware;
  std::unique_ptr<ApbMaster> drain_apb;
  std::unique_ptr<LinkController> link;
  std::unique_ptr<ApbMaster> mirror_apb;
  BridgeMemoryMonitor bridge_memory;
  PowerSupply power;
  PowerController power_controller;
  DrainTrace drain;
  Scoreboard scoreboard;
  Random random;

  double snapshot_rate = 0.0;
  // fail once no host request has completed for this many cycles while some are outstanding
  uint64_t hang_cycles = 30000;

  // per-cycle statistics
  uint64_t mem_w_beats = 0;
  uint64_t mem_r_beats = 0;
  uint64_t bridge_w_beats = 0;
  uint64_t link_w_beats = 0;
  std::function<void()> on_cycle;
  std::function<void(const MemWrite&)> on_mem_write;

 private:
  void drive_inputs();
  void sample_outputs();
  void check_rules();
  void notify();
  void notify_drain();
  void agents_observe();
  void check_drain_rules();
  void check_mirror_rules();
  void notify_mirror();
  template <typename Event>
  void broadcast(void (Observer::*call)(const Event&), const Event& event);
  ApbOpPtr apb_submit(ApbMaster& master, uint16_t addr, bool write, uint32_t data);
  void apb_write_on(ApbMaster& master, const char* port, uint16_t addr, uint32_t data);
  uint32_t apb_read_on(ApbMaster& master, const char* port, uint16_t addr);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vgdv_tb_top> top_;
  std::unique_ptr<Observer> model_;
  std::unique_ptr<Observer> logger_;
  // every observer, split into those that see both memory ports and those that take the bridge memory port as
  // their memory port
  std::vector<Observer*> observers_;
  std::vector<Observer*> full_observers_;
  std::vector<Observer*> bridge_observers_;
  std::vector<Observer*> models_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t last_link_b_ = 0;
  bool reset_low_ = true;
  bool reset_event_pending_ = false;
  std::array<bool, kHosts> link_up_{};
  std::array<bool, kHosts> link_seen_{};
  std::array<bool, kHosts> link_sampled_{};
  std::string error_;

  std::array<AxiRequestPins, kHosts> host_in_request_{};
  std::array<AxiResponsePins, kHosts> host_in_response_{};
  std::array<AxiRequestPins, kHosts> host_out_request_{};
  std::array<AxiResponsePins, kHosts> host_out_response_{};
  MemRequestPins mem_request_{};
  MemResponsePins mem_response_{};
  AxiRequestPins fw_request_{};
  AxiResponsePins fw_response_{};
  ApbPins apb_pins_{};
  bool apb_pready_ = false;
  uint32_t apb_prdata_ = 0;
  bool apb_pslverr_ = false;

  // drain sequencer pins
  ApbPins drain_apb_pins_{};
  bool drain_apb_pready_ = false;
  uint32_t drain_apb_prdata_ = 0;
  bool drain_apb_pslverr_ = false;
  MemRequestPins log_request_{};
  MemResponsePins log_response_{};
  bool power_level_ = true;
  bool drain_request_ = false;
  bool drain_ack_ = false;
  bool drain_done_ = false;
  bool drain_ok_ = false;
  bool drain_irq_ = false;
  std::array<ChannelRule, 2> log_rules_{};
  std::array<uint64_t, 3> log_serial_{};
  // last levels reported, kept through a reset so that a level that changed in it is reported at the release
  std::array<bool, 5> drain_levels_seen_{};
  bool power_reported_low_ = false;
  bool log_offer_waiting_ = false;
  // quiesce pair of the two cycles before, for the handshake rules
  bool request_before_ = false;
  bool request_two_before_ = false;
  bool ack_before_ = false;
  uint64_t cycles_since_reset_ = 0;

  std::array<std::array<ChannelRule, 5>, kHosts> host_in_rules_{};
  std::array<std::array<ChannelRule, 5>, kHosts> host_out_rules_{};
  std::array<ChannelRule, 5> mem_rules_{};
  std::array<ChannelRule, 5> fw_rules_{};

  // mirroring engine pins
  MemRequestPins bridge_request_{};
  MemResponsePins bridge_response_{};
  MemRequestPins link_request_{};
  MemResponsePins link_response_{};
  ApbPins mirror_apb_pins_{};
  bool mirror_apb_pready_ = false;
  uint32_t mirror_apb_prdata_ = 0;
  bool mirror_apb_pslverr_ = false;
  bool mirror_link_up_ = true;
  bool mirror_irq_ = false;
  std::array<bool, 2> mirror_levels_seen_{true, false};
  std::array<ChannelRule, 5> bridge_rules_{};
  std::array<ChannelRule, 3> link_rules_{};
  ChannelRule mirror_apb_rule_;
  std::array<uint64_t, 5> bridge_serial_{};
  std::array<uint64_t, 3> link_serial_{};

  // channel serials for the observer
  std::array<std::array<uint64_t, 5>, kHosts> host_in_serial_{};
  std::array<std::array<uint64_t, 5>, kHosts> host_out_serial_{};
  std::array<uint64_t, 5> mem_serial_{};
  std::array<uint64_t, 5> fw_serial_{};
};

}  // namespace gdv
