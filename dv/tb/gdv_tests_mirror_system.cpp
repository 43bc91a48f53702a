#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>

#include "../../include/gdv_drain_regs.h"
#include "../../include/gdv_mirror_regs.h"
#include "gdv_env.h"
#include "gdv_model_mirror.h"
#include "gdv_scoreboard_mirror.h"
#include "gdv_test_util.h"
#include "gdv_tests.h"

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string at(uint64_t cycle) { return " at cycle " + std::to_string(cycle); }

constexpr uint32_t kOff = GDV_MIRROR_STATE_OFF;
constexpr uint32_t kSync = GDV_MIRROR_STATE_SYNC;
constexpr uint32_t kBroken = GDV_MIRROR_STATE_BROKEN;

uint32_t state_field(uint32_t value) { return GDV_MIRROR_STATE_STATE(value); }
bool link_up_field(uint32_t value) { return (value & GDV_MIRROR_STATE_LINK_UP) != 0; }

const char* state_name(uint32_t state) {
  static const char* const names[] = {"OFF", "SYNC", "BROKEN", "3"};
  return names[state & 3];
}

constexpr uint64_t cycles_of_ns(uint64_t ns) { return (ns * 1000 + kClockPeriodPs - 1) / kClockPeriodPs; }

// fabric and partner both answer after a uniform 300 to 800 ns
void set_appliance_latency(Env& env) {
  env.fabric->b_latency_min = cycles_of_ns(300);
  env.fabric->b_latency_max = 800000 / kClockPeriodPs;
  env.link->b_latency_min = env.fabric->b_latency_min;
  env.link->b_latency_max = env.fabric->b_latency_max;
}

// partner base and timeout written in OFF, then EN, and SYNC read back
std::string enable_mirror(Env& env, uint32_t base, uint32_t timeout = GDV_MIRROR_TIMEOUT_RESET) {
  env.link->expected_base = base;
  env.mirror_write(GDV_MIRROR_REG_BASE, base);
  env.mirror_write(GDV_MIRROR_REG_TIMEOUT, timeout);
  env.mirror_write(GDV_MIRROR_REG_CTRL, GDV_MIRROR_CTRL_EN);
  if (!env.error().empty()) return env.error();
  const uint32_t state = env.mirror_read(GDV_MIRROR_REG_STATE);
  if (!env.error().empty()) return env.error();
  if (state_field(state) != kSync)
    return std::string("MIRROR_STATE reads ") + state_name(state) + " after EN with the link up, expected SYNC";
  if (env.mirror_read(GDV_MIRROR_REG_CTRL) != 1 && env.error().empty()) return "MIRROR_CTRL does not read EN in SYNC";
  return env.error();
}

// engine idle: no link burst outstanding or owed
std::string check_engine_idle(Env& env, uint32_t expected_state) {
  const uint32_t state = env.mirror_read(GDV_MIRROR_REG_STATE);
  if (!env.error().empty()) return env.error();
  if (state_field(state) != expected_state)
    return std::string("MIRROR_STATE reads ") + state_name(state) + ", expected " + state_name(expected_state);
  if (!link_up_field(state) && env.link->link_up()) return "MIRROR_STATE shows the link down while it is up";
  if (GDV_MIRROR_STATE_OUTSTANDING(state) != 0 || GDV_MIRROR_STATE_OWED(state) != 0)
    return "MIRROR_STATE reads " + hex(state) + " with the ports idle, expected no outstanding or owed link burst";
  return {};
}

// While mirroring stays in SYNC every persistent write of the bridge is mirrored, so the n-th persistent burst on
// the bridge memory port pairs with the n-th link burst. Each bridge B is then checked against the fabric B and the
// link B of its pair: it comes after both, and it is OKAY exactly when both are.
class MirrorCheck {
 public:
  MirrorCheck(Env& env, uint32_t base)
      : env_(env), base_(base), written_(env.bridge_memory.on_write), answered_(env.bridge_memory.on_b) {
    env.bridge_memory.on_write = [this](const MemWrite& write) {
      if (written_) written_(write);
      bridge_write(write);
    };
    env.bridge_memory.on_b = [this](const MemWrite& write) {
      if (answered_) answered_(write);
      bridge_b(write);
    };
    env.link->on_write = [this](const MemWrite& write) { link_write(write); };
    env.link->on_b = [this](const MemWrite& write) { link_b(write); };
    env.fabric->on_b = [this](const MemWrite& write) { fabric_[write.serial] = write; };
  }

  ~MirrorCheck() {
    env_.bridge_memory.on_write = written_;
    env_.bridge_memory.on_b = answered_;
    env_.link->on_write = nullptr;
    env_.link->on_b = nullptr;
    env_.fabric->on_b = nullptr;
  }

  // from a global reset on, until enabled again
  void reset() {
    armed = false;
    mirrored = answered = 0;
    bridge_.clear();
    pairs_.clear();
    link_.clear();
    fabric_.clear();
  }

  bool armed = true;
  uint64_t mirrored = 0;
  uint64_t answered = 0;
  const std::string& error() const { return error_; }

 private:
  void fail(const std::string& what) {
    if (error_.empty()) error_ = "mirror check: " + what;
    env_.fail(error_);
  }

  void bridge_write(const MemWrite& write) {
    if (armed && write.persistent) bridge_.push_back(write.serial);
  }

  void link_write(const MemWrite& write) {
    if (!armed) return;
    if (bridge_.empty()) {
      fail("link burst " + std::to_string(write.serial) + " to " + hex(write.addr) +
           " with no persistent bridge write to copy");
      return;
    }
    const uint64_t serial = bridge_.front();
    bridge_.pop_front();
    pairs_[serial] = write.serial;
    ++mirrored;
  }

  void link_b(const MemWrite& write) { link_[write.serial] = write; }

  void bridge_b(const MemWrite& write) {
    if (!armed) return;
    if (!write.persistent) {
      auto local = fabric_.find(write.serial);
      if (local == fabric_.end()) {
        fail("bridge B" + at(write.b_cycle) + " for plain write to " + hex(write.addr) + " before its fabric B");
      } else {
        if (write.resp != local->second.resp)
          fail("bridge B" + at(write.b_cycle) + " for plain write to " + hex(write.addr) +
               " is not the fabric's response");
        fabric_.erase(local);
      }
      return;
    }
    auto pair = pairs_.find(write.serial);
    if (pair == pairs_.end()) {
      fail("bridge B" + at(write.b_cycle) + " for persistent write " + std::to_string(write.serial) + " to " +
           hex(write.addr) + " that never went to the link");
      return;
    }
    auto copy = link_.find(pair->second);
    auto local = fabric_.find(write.serial);
    if (copy == link_.end() || local == fabric_.end()) {
      fail("bridge B" + at(write.b_cycle) + " for write to " + hex(write.addr) + " before its " +
           (copy == link_.end() ? "link" : "fabric") + " B");
      return;
    }
    const MemWrite& link = copy->second;
    const MemWrite& fabric = local->second;
    if (link.addr != ((uint64_t(base_) << kLinkBaseShift) | write.addr) || link.len != write.len || link.id != write.id)
      fail("link burst " + std::to_string(link.serial) + " (ID " + hex(link.id) + ", " + hex(link.addr) + ", len " +
           std::to_string(link.len) + ") does not copy bridge write " + std::to_string(write.serial) + " (ID " +
           hex(write.id) + ", " + hex(write.addr) + ", len " + std::to_string(write.len) + ")");
    std::vector<std::pair<uint64_t, uint8_t>> copied;
    for (const auto& byte : link.bytes) copied.emplace_back(byte.first & kLinkLocalMask, byte.second);
    if (copied != write.bytes) fail("link burst " + std::to_string(link.serial) + " data differs from the bridge's");
    if (fabric.bytes != write.bytes) fail("fabric write " + std::to_string(fabric.serial) + " data differs");
    const Resp expected = fabric.resp != Resp::okay ? fabric.resp
                          : link.resp != Resp::okay  ? Resp::slverr
                                                     : Resp::okay;
    if (write.resp != expected)
      fail("bridge B" + at(write.b_cycle) + " for " + hex(write.addr) + " is " +
           std::to_string(static_cast<int>(write.resp)) + ", fabric B " + std::to_string(static_cast<int>(fabric.resp)) +
           " and link B " + std::to_string(static_cast<int>(link.resp)) + " give " +
           std::to_string(static_cast<int>(expected)));
    link_.erase(copy);
    fabric_.erase(local);
    pairs_.erase(pair);
    ++answered;
  }

  Env& env_;
  uint32_t base_;
  std::function<void(const MemWrite&)> written_;
  std::function<void(const MemWrite&)> answered_;
  std::string error_;
  std::deque<uint64_t> bridge_;
  std::map<uint64_t, uint64_t> pairs_;
  std::map<uint64_t, MemWrite> link_;
  std::map<uint64_t, MemWrite> fabric_;
};

// every byte of the persistent host writes answered OKAY, in an image at its memory address, with the value written.
// The writes go to fresh addresses, so no later write changes them.
std::string check_in_image(const PersistImage& image, const char* name, int host, const std::vector<OpPtr>& writes,
                           uint64_t accepted_by, uint64_t* bytes = nullptr) {
  for (const OpPtr& op : writes) {
    if (!op->accepted || op->accept_cycle > accepted_by || op->bresp != Resp::okay) continue;
    const int window = static_cast<int>((op->addr - window_base(host, 0)) >> 32);
    if (window < 0 || window > 3) continue;
    const uint64_t memory = window_xlat(host, window) + (op->addr - window_base(host, window));
    const uint64_t first = op->addr & 31;
    for (size_t lane = first; lane < op->data.size(); ++lane) {
      if (!((op->strb[lane / 32] >> (lane % 32)) & 1)) continue;
      uint8_t value = 0;
      const uint64_t addr = memory - first + lane;
      if (!image.read(addr, &value, nullptr))
        return std::string(name) + " lacks byte " + hex(addr) + " of host " + std::to_string(host) + " write to " +
               hex(op->addr) + " answered OKAY";
      if (value != op->data[lane])
        return std::string(name) + " holds " + hex(value) + " at " + hex(addr) + ", host " + std::to_string(host) +
               " wrote " + hex(op->data[lane]);
      if (bytes) ++*bytes;
    }
  }
  return {};
}

// the partner image holds exactly what the local image holds, both having only mirrored persistent writes
std::string compare_images(const PersistImage& local, const PersistImage& partner) {
  for (const auto& entry : partner.lines()) {
    for (int offset = 0; offset < kMemBeatBytes; ++offset) {
      if (!((entry.second.valid >> offset) & 1)) continue;
      const uint64_t addr = entry.first * kMemBeatBytes + offset;
      uint8_t value = 0;
      if (!local.read(addr, &value, nullptr)) return "partner image holds " + hex(addr) + ", the local image does not";
      if (value != entry.second.data[offset])
        return "byte " + hex(addr) + " is " + hex(entry.second.data[offset]) + " in the partner image and " +
               hex(value) + " in the local image";
    }
  }
  for (const auto& entry : local.lines()) {
    for (int offset = 0; offset < kMemBeatBytes; ++offset) {
      if (!((entry.second.valid >> offset) & 1) || (entry.second.writer[offset] & kLogWriter)) continue;
      const uint64_t addr = entry.first * kMemBeatBytes + offset;
      if (!partner.read(addr, nullptr, nullptr)) return "local image holds " + hex(addr) + ", the partner image does not";
    }
  }
  return {};
}

// back-to-back writes of one host to fresh 256-byte blocks of one window
class Writer {
 public:
  Writer(Env& env, int host, int window, uint64_t bytes = 256) : env_(env), host_(host), window_(window), bytes_(bytes) {}

  size_t depth = 8;
  bool enabled = true;
  std::vector<OpPtr> writes;

  void top_up() {
    while (enabled && env_.host[host_]->outstanding() < depth && next_ < kBlocks) {
      const uint64_t addr = window_base(host_, window_) + next_ * 256;
      writes.push_back(
          env_.host_write(host_, static_cast<uint32_t>(next_ % 4), addr, random_bytes(env_.random, bytes_)));
      ++next_;
    }
  }

 private:
  static constexpr uint64_t kBlocks = 4000;

  Env& env_;
  int host_;
  int window_;
  uint64_t bytes_;
  uint64_t next_ = 0;
};

// back-to-back 256-byte writes of one host to random blocks of its own window 0
class RandomBlocks {
 public:
  RandomBlocks(Env& env, int host) : env_(env), host_(host) {}

  void top_up() {
    while (env_.host[host_]->outstanding() < 8) {
      const uint64_t block = env_.random.below(uint64_t{1} << (kWindowSizeLog2 - 8));
      env_.host_write(host_, static_cast<uint32_t>(next_++ % 4), window_base(host_, 0) + block * 256, payload_, 2);
    }
  }

 private:
  Env& env_;
  int host_;
  uint64_t next_ = 0;
  std::vector<uint8_t> payload_ = std::vector<uint8_t>(256, 0x5C);
};

// mirrored writes of every host, persistent and plain, with the B, both images and the link addresses checked
std::string test_mirror_smoke(TestRun& run, Env& env) {
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 5);
  for (int host = 0; host < kHosts; ++host) env.setup_group(host, 0, 0);
  if (!env.error().empty()) return env.error();

  if (env.mirror_read(GDV_MIRROR_REG_ID) != GDV_MIRROR_ID && env.error().empty()) return "MIRROR_ID does not read 0x47444D01";
  std::string result = check_engine_idle(env, kOff);
  if (!result.empty()) return result;
  const uint32_t base = 0x5A3;
  if (!(result = enable_mirror(env, base)).empty()) return result;
  MirrorCheck check(env, base);

  uint64_t fabric_persistent = 0;
  env.on_mem_write = [&](const MemWrite& write) { fabric_persistent += write.persistent; };
  std::array<std::vector<OpPtr>, kHosts> writes;
  std::vector<std::pair<uint64_t, size_t>> plain;
  for (int host = 0; host < kHosts; ++host) {
    for (int window = 0; window < 4; ++window) {
      writes[host].push_back(env.host_write(host, 1, window_base(host, window) + 0x1000 * (host + 1),
                                            random_bytes(env.random, 256)));
      writes[host].push_back(env.host_write(host, 2, window_base(host, window) + 0x1000 * (host + 1) + 0x344,
                                            random_bytes(env.random, 40)));
    }
    const uint64_t offset = 0x2000 + 0x100 * host;
    writes[host].push_back(env.host_write(host, 3, window_base(host, 4) + offset, random_bytes(env.random, 128)));
    plain.emplace_back(window_xlat(host, 4) + offset, 128);
    env.reg_write(host, reg::kFlushReq, 0x5A);
  }
  for (int host = 0; host < kHosts; ++host) {
    for (const OpPtr& op : writes[host]) {
      if (!env.wait_op(op, 5000)) return env.error();
      if (op->bresp != Resp::okay) return "mirrored write to " + hex(op->addr) + " answered " + std::to_string(int(op->bresp));
    }
  }
  for (int host = 0; host < kHosts; ++host) {
    if (!env.run_until([&] { return env.scoreboard.records(host, 0) >= 1; }, 5000))
      return env.error().empty() ? "no record of host " + std::to_string(host) : env.error();
    if (env.scoreboard.last_record_status(host, 0) != 1) return "flush of host " + std::to_string(host) + " failed";
  }
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle after the writes");

  for (int host = 0; host < kHosts; ++host) {
    if (!(result = check_in_image(env.fabric->image(), "local image", host, writes[host], env.cycle())).empty())
      return result;
    if (!(result = check_in_image(env.partner_image(), "partner image", host, writes[host], env.cycle())).empty())
      return result;
  }
  for (const auto& range : plain) {
    for (uint64_t addr = range.first; addr < range.first + range.second; ++addr) {
      if (env.partner_image().read(addr, nullptr, nullptr))
        return "plain write byte " + hex(addr) + " reached the partner image";
    }
  }
  if (env.link->bursts() != fabric_persistent)
    return std::to_string(env.link->bursts()) + " link bursts for " + std::to_string(fabric_persistent) +
           " persistent memory bursts";
  if (check.answered != fabric_persistent)
    return std::to_string(check.answered) + " mirrored B checked of " + std::to_string(fabric_persistent);
  if (!(result = compare_images(env.fabric->image(), env.partner_image())).empty()) return result;
  if (!(result = check_engine_idle(env, kSync)).empty()) return result;
  if (env.mirror_read(GDV_MIRROR_REG_MISSED) != 0 && env.error().empty()) return "MIRROR_MISSED counted a write";
  if (env.mirror_read(GDV_MIRROR_REG_HELD) != 0 && env.error().empty()) return "MIRROR_HELD counted with no overlap";
  if (env.mirror_read(GDV_MIRROR_REG_STATUS) != 0 && env.error().empty()) return "MIRROR_STATUS set with no break";
  run.figures.push_back("mirrored bursts " + std::to_string(check.mirrored) + ", link W beats " +
                        std::to_string(env.link->w_beats()));
  env.on_mem_write = nullptr;
  return finish(env);
}

// four hosts stream to disjoint random blocks with mirroring on; memory W utilization against the bridge's target
struct MirrorStream {
  uint64_t w_beats = 0;
  uint64_t link_beats = 0;
  uint32_t held = 0;
  std::array<uint64_t, kHosts> bytes{};
  std::string error;
};

MirrorStream mirror_stream(TestRun& run, uint64_t warmup, uint64_t cycles, uint64_t link_hold) {
  MirrorStream result;
  Env env(run.seed, run.argc, run.argv);
  env.scoreboard.check_data = false;
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  set_weights(env, {1, 1, 1, 1});
  set_appliance_latency(env);
  const uint32_t base = 0x2C1;
  // above 50 us, so the held link B never times out
  result.error = enable_mirror(env, base, 0x40000);
  if (!result.error.empty()) return result;
  MirrorCheck check(env, base);

  std::vector<RandomBlocks> sources;
  for (int host = 0; host < kHosts; ++host) sources.emplace_back(env, host);
  bool measuring = false;
  uint64_t start = 0;
  env.on_cycle = [&] {
    for (RandomBlocks& source : sources) source.top_up();
    if (link_hold && measuring && env.cycle() == start + link_hold) env.link->release(0);
  };
  env.on_mem_write = [&](const MemWrite& write) {
    if (!measuring) return;
    const int host = host_of_memory(write.addr);
    if (host >= 0 && host < kHosts) result.bytes[host] += write.bytes.size();
  };

  env.run(warmup);
  start = env.cycle();
  const uint64_t beats_before = env.mem_w_beats;
  const uint64_t link_before = env.link_w_beats;
  if (link_hold) env.link->hang(0, start);
  measuring = true;
  env.run(cycles);
  measuring = false;
  result.w_beats = env.mem_w_beats - beats_before;
  result.link_beats = env.link_w_beats - link_before;
  env.on_cycle = nullptr;
  env.on_mem_write = nullptr;
  env.link->release(-1);
  if (!env.error().empty()) {
    result.error = env.error();
    return result;
  }
  if (!env.run_until([&] { return env.idle(); }, 50000)) {
    result.error = stuck(env, "streams did not drain");
    return result;
  }
  result.held = env.mirror_read(GDV_MIRROR_REG_HELD);
  if (result.error.empty()) result.error = check_engine_idle(env, kSync);
  if (result.error.empty() && env.mirror_read(GDV_MIRROR_REG_MISSED) != 0) result.error = "MIRROR_MISSED counted a write";
  if (result.error.empty() && check.answered != check.mirrored)
    result.error = std::to_string(check.answered) + " of " + std::to_string(check.mirrored) + " mirrored writes answered";
  if (!result.error.empty()) return result;
  env.finish();
  result.error = env.error();
  return result;
}

std::string test_perf_mirror_throughput(TestRun& run) {
  const uint64_t cycles = 200000;
  MirrorStream result = mirror_stream(run, 5000, cycles, 0);
  const double utilization = 100.0 * static_cast<double>(result.w_beats) / static_cast<double>(cycles);
  const double link = 100.0 * static_cast<double>(result.link_beats) / static_cast<double>(cycles);
  run.figures.push_back("memory W utilization with mirroring on " + format("%.2f%%", utilization) + " over " +
                        std::to_string(cycles) + " cycles (target >= 92%), link W utilization " +
                        format("%.2f%%", link) + ", MIRROR_HELD " + std::to_string(result.held));
  if (!result.error.empty()) return result.error;
  if (utilization < 92.0) return "memory W utilization " + format("%.2f%%", utilization) + " below 92%";
  if (result.held != 0) return "MIRROR_HELD reads " + std::to_string(result.held) + " with disjoint blocks";
  return {};
}

std::string test_perf_mirror_isolation(TestRun& run) {
  const uint64_t hold = cycles_of_ns(50000);
  MirrorStream free_run = mirror_stream(run, 5000, hold, 0);
  if (!free_run.error.empty()) return "run without the hold: " + free_run.error;
  MirrorStream held_run = mirror_stream(run, 5000, hold, hold);
  if (!held_run.error.empty()) return "run with the hold: " + held_run.error;

  std::string figure = "mirrored throughput of hosts 1-3 with host 0's link B held " + std::to_string(hold) +
                       " cycles vs free:";
  std::string failure;
  for (int host = 1; host < kHosts; ++host) {
    const double before = static_cast<double>(free_run.bytes[host]);
    const double after = static_cast<double>(held_run.bytes[host]);
    const double loss = before > 0 ? 100.0 * (before - after) / before : 100.0;
    figure += " host" + std::to_string(host) + " " + format("%+.2f%%", -loss);
    if (loss > 5.0 && failure.empty())
      failure = "host " + std::to_string(host) + " lost " + format("%.2f%%", loss) + " of its throughput";
  }
  run.figures.push_back(figure + " (target loss <= 5%)");
  return failure;
}

// drain sequencer set up beside the engine, every host with windows 0-3 persistent and groups set up
std::string bring_up(Env& env, const DrainSetup& setup, int windows) {
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, windows);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  env.drain_configure(setup);
  return env.error();
}

std::string drain_release(Env& env) {
  ApbOpPtr op = env.drain_command(GDV_DRAIN_CMD_RELEASE);
  if (!env.error().empty()) return env.error();
  if (op->slverr) return "RELEASE got PSLVERR";
  if (!env.wait_drain_idle()) return env.error();
  return {};
}

// a power-fail drain under mirrored load: a clean log, and every write answered before it in both snapshots
std::string test_drain_mirror_load(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.log_id = 0x31770001u;
  std::string result = bring_up(env, setup, 1);
  if (!result.empty()) return result;
  set_appliance_latency(env);
  env.fabric->log.b_latency_min = env.fabric->b_latency_min;
  env.fabric->log.b_latency_max = env.fabric->b_latency_max;
  const uint32_t base = 0x7E0;
  if (!(result = enable_mirror(env, base)).empty()) return result;
  MirrorCheck check(env, base);

  std::vector<std::unique_ptr<Writer>> writers;
  for (int host = 0; host < kHosts; ++host) writers.push_back(std::make_unique<Writer>(env, host, 0));
  env.on_cycle = [&] {
    for (auto& writer : writers) writer->top_up();
  };
  env.run(3000);
  env.power_fail();
  if (!env.wait_drain_done(20000)) return env.error();
  const uint64_t request = env.drain.request_rise;
  const bool acked = env.drain.ack_seen && env.drain.ack_rise >= request;
  if (!acked) return "quiesce under mirrored load not acknowledged";
  if (!env.power_controller.ok_at_done) return "drain_ok low after a clean drain under mirrored load";

  const DrainLog log = env.read_drain_log(setup.log_addr);
  if (log[GDV_DRAIN_LOG_WORD_SIGNATURE] != GDV_DRAIN_LOG_SIGNATURE) return "log signature missing";
  if (log[GDV_DRAIN_LOG_WORD_ID] != setup.log_id) return "log ID reads " + hex(log[GDV_DRAIN_LOG_WORD_ID]);
  const uint32_t flags = GDV_DRAIN_LOG_FLAG_CAUSE_PF | GDV_DRAIN_LOG_FLAG_CLEAN | GDV_DRAIN_LOG_FLAG_PROTECTED;
  if (log[GDV_DRAIN_LOG_WORD_FLAGS] != flags)
    return "log flags read " + hex(log[GDV_DRAIN_LOG_WORD_FLAGS]) + ", expected " + hex(flags);
  if (log[GDV_DRAIN_LOG_WORD_ERRORS] != 0) return "log error bits read " + hex(log[GDV_DRAIN_LOG_WORD_ERRORS]);
  if (log[GDV_DRAIN_LOG_WORD_TRACKERS] != 0) return "log shows trackers in use after a clean quiesce";

  uint64_t local_bytes = 0;
  uint64_t partner_bytes = 0;
  for (int host = 0; host < kHosts; ++host) {
    const auto& writes = writers[host]->writes;
    if (!(result = check_in_image(env.fabric->snapshot(), "local snapshot", host, writes, request, &local_bytes))
             .empty())
      return result;
    if (!(result = check_in_image(env.link->snapshot(), "partner snapshot", host, writes, request, &partner_bytes))
             .empty())
      return result;
  }
  run.figures.push_back("bytes of writes accepted before the drain point in the local snapshot " +
                        std::to_string(local_bytes) + ", in the partner snapshot " + std::to_string(partner_bytes));
  if (local_bytes == 0) return "no write was answered before the drain point, so the case was not reached";

  env.power_restore();
  env.run(8);
  if (!(result = drain_release(env)).empty()) return result;
  env.run(1500);
  for (auto& writer : writers) writer->enabled = false;
  env.on_cycle = nullptr;
  if (!env.run_until([&] { return env.idle(); }, 20000)) return stuck(env, "writes did not drain after the release");
  if (!(result = compare_images(env.fabric->image(), env.partner_image())).empty()) return result;
  if (!(result = check_engine_idle(env, kSync)).empty()) return result;
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x77);
  return finish(env);
}

// a hung link with MIRROR_TIMEOUT below DRAIN_LIMIT: the timeout breaks the mirror and fails the waiting writes, so
// the quiesce completes with the groups of those writes in error
std::string test_drain_mirror_hang(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.drain_limit = 40000;
  std::string result = bring_up(env, setup, 4);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  const uint32_t base = 0x0C4;
  const uint32_t timeout = 6000;
  if (!(result = enable_mirror(env, base, timeout)).empty()) return result;
  env.mirror_write(GDV_MIRROR_REG_IRQ_EN, GDV_MIRROR_STATUS_TIMEOUT);

  // hosts 0 and 2 write persistent groups 1 and 3 into the hung link
  uint64_t bursts = 0;
  env.on_mem_write = [&](const MemWrite& write) { bursts += write.persistent; };
  std::vector<MemWrite> answers;
  auto answered = env.bridge_memory.on_b;
  env.bridge_memory.on_b = [&](const MemWrite& write) {
    if (answered) answered(write);
    answers.push_back(write);
  };
  env.link->hang(-1, env.cycle());
  for (int chunk = 0; chunk < 6; ++chunk) {
    env.host_write(0, chunk % 4, window_base(0, 1) + 0x400 * chunk, random_bytes(env.random, 256));
    env.host_write(2, chunk % 4, window_base(2, 3) + 0x400 * chunk, random_bytes(env.random, 128));
  }
  env.run(300);
  if (!env.error().empty()) return env.error();
  if (!answers.empty()) return "memory write to " + hex(answers.front().addr) + " answered while the link is hung";

  ApbOpPtr start = env.drain_command(GDV_DRAIN_CMD_START);
  if (!env.error().empty()) return env.error();
  if (start->slverr) return "START got PSLVERR";
  if (!env.wait_drain_done(setup.drain_limit + 5000)) return env.error();
  const uint64_t request = env.drain.request_rise;
  if (!env.drain.ack_seen || env.drain.ack_rise < request || env.drain.ack_rise - request >= setup.drain_limit)
    return "quiesce not acknowledged within DRAIN_LIMIT although MIRROR_TIMEOUT is below it";
  if (env.power_controller.ok_at_done) return "drain_ok high with writes of groups 1 and 3 failed by the mirror";
  env.bridge_memory.on_b = answered;

  // every write failed by the first timeout, no earlier than it and within its bound
  if (answers.size() != bursts)
    return std::to_string(answers.size()) + " of " + std::to_string(bursts) + " hung writes answered by the drain";
  uint64_t first_aw = ~uint64_t{0};
  for (const MemWrite& write : answers) first_aw = std::min(first_aw, write.aw_cycle);
  for (const MemWrite& write : answers) {
    const std::string name = "memory write to " + hex(write.addr) + " answered" + at(write.b_cycle);
    if (write.resp != Resp::slverr) return name + " with " + std::to_string(int(write.resp)) + ", expected SLVERR";
    if (write.b_cycle <= first_aw + timeout) return name + ", before MIRROR_TIMEOUT ran out";
    if (write.b_cycle > write.aw_cycle + timeout + env.fabric->b_latency_max + 16)
      return name + ", later than MIRROR_TIMEOUT and the fabric latency allow";
  }

  const DrainLog log = env.read_drain_log(setup.log_addr);
  const uint32_t flags = GDV_DRAIN_LOG_FLAG_CAUSE_START | GDV_DRAIN_LOG_FLAG_CLEAN;
  if (log[GDV_DRAIN_LOG_WORD_FLAGS] != flags)
    return "log flags read " + hex(log[GDV_DRAIN_LOG_WORD_FLAGS]) + ", expected " + hex(flags);
  const uint32_t errors = GDV_DRAIN_LOG_ERROR_PENDING(0, 1) | GDV_DRAIN_LOG_ERROR_PENDING(2, 3);
  if (log[GDV_DRAIN_LOG_WORD_ERRORS] != errors)
    return "log error bits read " + hex(log[GDV_DRAIN_LOG_WORD_ERRORS]) + ", expected " + hex(errors);

  // the timeout broke the mirror and raised the interrupt
  const uint32_t state = env.mirror_read(GDV_MIRROR_REG_STATE);
  if (state_field(state) != kBroken)
    return std::string("MIRROR_STATE reads ") + state_name(state) + " after the timeout, expected BROKEN";
  const uint32_t status = env.mirror_read(GDV_MIRROR_REG_STATUS);
  if (!(status & GDV_MIRROR_STATUS_TIMEOUT)) return "MIRROR_STATUS reads " + hex(status) + " without TIMEOUT";
  if (!(status & GDV_MIRROR_STATUS_MISSED)) return "MIRROR_STATUS reads " + hex(status) + " without MISSED";
  if (!env.mirror_irq()) return "mirror_irq low with TIMEOUT and its enable set";
  const uint32_t missed = env.mirror_read(GDV_MIRROR_REG_MISSED);
  if (missed != bursts)
    return "MIRROR_MISSED reads " + std::to_string(missed) + " after " + std::to_string(bursts) +
           " mirrored bursts failed";
  env.on_mem_write = nullptr;
  if (!(result = drain_release(env)).empty()) return result;

  // the owed link B come back and are dropped, then RESUME is taken
  env.link->release(-1);
  if (!env.run_until([&] { return env.link->idle(); }, 5000)) return stuck(env, "owed link B never returned");
  env.run(10);
  if (!(result = check_engine_idle(env, kBroken)).empty()) return result;
  env.mirror_write(GDV_MIRROR_REG_CMD, GDV_MIRROR_CMD_RESUME);
  if (!(result = check_engine_idle(env, kSync)).empty()) return result;
  env.mirror_write(GDV_MIRROR_REG_STATUS, GDV_MIRROR_STATUS_MASK);
  env.run(2);
  if (env.mirror_irq()) return "mirror_irq high after MIRROR_STATUS was cleared";
  return finish(env);
}

// a host's link-down with mirrored writes in flight: what reached memory is mirrored and answered, the rest dropped
std::string test_mirror_host_link_down(TestRun& run, Env& env) {
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) env.setup_group(host, 0, 0);
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;
  set_appliance_latency(env);
  const uint32_t base = 0x133;
  std::string result = enable_mirror(env, base);
  if (!result.empty()) return result;
  MirrorCheck check(env, base);

  const int victim = 2;
  Writer cut(env, victim, 0, 224);
  Writer steady(env, 0, 1);
  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host : {1, 3}) traffic.push_back(std::make_unique<RandomTraffic>(env, host, 4, 400));
  env.host[victim]->w_leads_aw = false;
  env.host[victim]->w_gap = 0.7;
  env.on_cycle = [&] {
    cut.top_up();
    steady.top_up();
    for (auto& source : traffic) source->top_up();
  };
  env.run(1200);
  OpPtr burst;
  if (!env.run_until([&] {
        burst = env.host[victim]->burst_in_progress();
        return burst && burst->accepted;
      }, 4000))
    return "no accepted burst of the victim in progress";
  const uint64_t mirrored_before = check.mirrored;
  env.set_link(victim, false);
  env.run(50);
  env.set_link(victim, true);
  env.run(400);
  cut.enabled = false;
  if (!env.run_until([&] {
        return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
      }, 200000))
    return stuck(env, "traffic of the other hosts did not finish");
  steady.enabled = false;
  env.on_cycle = nullptr;
  if (!env.run_until([&] { return env.idle(); }, 20000)) return stuck(env, "ports did not drain after the link-down");
  if (burst->bresp != Resp::slverr) return "write cut by the link-down did not get SLVERR";
  if (check.mirrored == mirrored_before) return "no write was mirrored after the link-down";
  if (check.answered != check.mirrored)
    return std::to_string(check.answered) + " of " + std::to_string(check.mirrored) + " mirrored writes answered";

  if (!(result = check_in_image(env.partner_image(), "partner image", 0, steady.writes, env.cycle())).empty())
    return result;
  if (!(result = check_in_image(env.partner_image(), "partner image", victim, cut.writes, env.cycle())).empty())
    return result;
  if (!(result = compare_images(env.fabric->image(), env.partner_image())).empty()) return result;
  if (!(result = check_engine_idle(env, kSync)).empty()) return result;
  if (env.mirror_read(GDV_MIRROR_REG_MISSED) != 0 && env.error().empty())
    return "MIRROR_MISSED counted a write with the mirror link healthy";
  return finish(env);
}

// a global reset in mid-traffic with mirroring on, and accesses on the bridge and the engine's APB in the first
// cycle after it
std::string test_mirror_reset_midtraffic(TestRun& run, Env& env) {
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  if (!env.error().empty()) return env.error();
  const uint32_t base = 0x9D2;
  std::string result = enable_mirror(env, base, 0x8000);
  if (!result.empty()) return result;
  MirrorCheck check(env, base);

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 0; host < kHosts; ++host) traffic.push_back(std::make_unique<RandomTraffic>(env, host, 4, 100000));
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };
  env.run(2500 + env.random.below(1000));
  env.on_cycle = nullptr;
  if (!env.error().empty()) return env.error();
  if (env.link->bursts_waiting_for_b() == 0) return "no link burst in flight at the reset, so the case was not reached";

  env.assert_reset();
  check.reset();
  env.run(5 + env.random.below(10));
  if (!env.error().empty()) return env.error();
  env.release_reset();

  // accesses presented in the first cycle after reset
  std::array<OpPtr, kHosts> first{};
  first[0] = env.host_write(0, 0x12, window_base(0, 0) + 0x80, random_bytes(env.random, 32));
  for (int host = 1; host < kHosts; ++host) first[host] = env.reg_read(host, reg::kHostInfo, 0x11);
  ApbOpPtr apb = env.apb(reg::kApbHostBase + reg::kApbWinEn, false, 0);
  ApbOpPtr control = env.mirror_apb_op(GDV_MIRROR_REG_CTRL, false, 0);
  ApbOpPtr identity = env.mirror_apb_op(GDV_MIRROR_REG_ID, false, 0);
  for (int host = 0; host < kHosts; ++host) {
    if (!env.wait_op(first[host], 2000)) return env.error();
  }
  if (!env.run_until([&] { return apb->done && identity->done; }, 200)) return "APB reads after reset never completed";
  if (apb->rdata != 0 || apb->slverr) return "WIN_EN of host 0 not back to zero after reset";
  if (control->slverr || control->rdata != 0) return "MIRROR_CTRL reads " + hex(control->rdata) + " after reset";
  if (identity->slverr || identity->rdata != GDV_MIRROR_ID) return "MIRROR_ID reads " + hex(identity->rdata) + " after reset";

  // reset values of the engine
  const std::pair<uint8_t, uint32_t> values[] = {{GDV_MIRROR_REG_STATUS, 0}, {GDV_MIRROR_REG_IRQ_EN, 0},
                                                 {GDV_MIRROR_REG_BASE, 0},   {GDV_MIRROR_REG_TIMEOUT, GDV_MIRROR_TIMEOUT_RESET},
                                                 {GDV_MIRROR_REG_MISSED, 0}, {GDV_MIRROR_REG_HELD, 0}};
  for (const auto& entry : values) {
    const uint32_t value = env.mirror_read(entry.first);
    if (!env.error().empty()) return env.error();
    if (value != entry.second)
      return "mirror register " + hex(entry.first) + " reads " + hex(value) + " after reset, expected " +
             hex(entry.second);
  }
  if (!(result = check_engine_idle(env, kOff)).empty()) return "after reset: " + result;

  // back to service with mirroring on
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "setup after reset did not finish");
  const PersistImage old_partner = env.partner_image();
  env.link->clear_image();
  if (!(result = enable_mirror(env, base)).empty()) return result;
  check.armed = true;
  traffic.clear();
  for (int host = 0; host < kHosts; ++host) traffic.push_back(std::make_unique<RandomTraffic>(env, host, 4, 300));
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };
  if (!env.run_until([&] {
        return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
      }, 200000))
    return stuck(env, "traffic after reset did not finish");
  env.on_cycle = nullptr;
  if (!env.run_until([&] { return env.idle(); }, 20000)) return stuck(env, "ports did not drain");
  if (check.mirrored == 0) return "no write mirrored after the reset";
  if (check.answered != check.mirrored)
    return std::to_string(check.answered) + " of " + std::to_string(check.mirrored) + " mirrored writes answered";
  if (old_partner.lines().empty()) return "nothing was mirrored before the reset, so the case was not reached";
  if (!(result = compare_images(env.fabric->image(), env.partner_image())).empty()) return result;
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x1234);
  return finish(env);
}

// random traffic with cross-host overlaps in a shared window, link and fabric errors, hangs, link drops, EN
// changes, breaks and resumes, all judged by the engine's model

constexpr int kSharedWindow = 5;
constexpr uint64_t kShared = 0x0000060000000000ull;
constexpr uint64_t kSharedBlocks = 16;

// writes of one host into its own 64-byte lane of a few shared blocks, so that hosts meet on blocks and never on
// bytes
class SharedWriter {
 public:
  SharedWriter(Env& env, int host) : env_(env), host_(host) {}

  double rate = 0.02;
  bool enabled = true;

  void top_up() {
    if (!enabled || env_.host[host_]->outstanding() >= 8 || !env_.random.chance(rate)) return;
    const uint64_t block = env_.random.below(kSharedBlocks);
    const uint64_t offset = env_.random.below(64);
    const uint64_t length = 1 + env_.random.below(64 - offset);
    env_.host_write(host_, static_cast<uint32_t>(env_.random.below(8)),
                    window_base(host_, kSharedWindow) + block * 256 + 64 * host_ + offset,
                    random_bytes(env_.random, length), 2);
  }

 private:
  Env& env_;
  int host_;
};

// firmware and the link: one disturbance at a time, and resynchronization whenever the engine allows it
class Disturber {
 public:
  Disturber(Env& env, uint32_t timeout) : env_(env), timeout_(timeout) {}

  bool enabled = true;
  uint64_t hangs = 0;
  uint64_t drops = 0;
  uint64_t disables = 0;
  uint64_t resumes = 0;
  uint64_t enables = 0;
  uint64_t refused = 0;
  uint64_t breaks_seen = 0;

  void step() {
    Random& random = env_.random;
    const uint64_t now = env_.cycle();
    if (until_ && now >= until_) end_event();
    if (enabled && !until_ && random.chance(0.0008)) start_event();

    // poll MIRROR_STATE and resume when nothing is outstanding
    if (op_ && op_->done) {
      const ApbOpPtr done = op_;
      op_.reset();
      if (done->addr == GDV_MIRROR_REG_STATE && !done->write) {
        const uint32_t state = GDV_MIRROR_STATE_STATE(done->rdata);
        if (state == GDV_MIRROR_STATE_BROKEN && last_state_ != GDV_MIRROR_STATE_BROKEN) ++breaks_seen;
        last_state_ = state;
        const bool quiet = GDV_MIRROR_STATE_OUTSTANDING(done->rdata) == 0 && GDV_MIRROR_STATE_OWED(done->rdata) == 0 &&
                           (done->rdata & GDV_MIRROR_STATE_LINK_UP);
        // now and then firmware tries too early, which the engine must refuse
        const bool blind = env_.random.chance(0.1);
        if ((quiet || blind) && !disabled_ && state == GDV_MIRROR_STATE_BROKEN) {
          op_ = env_.mirror_apb_op(GDV_MIRROR_REG_CMD, true, GDV_MIRROR_CMD_RESUME);
          ++resumes;
        } else if ((quiet || blind) && !disabled_ && state == GDV_MIRROR_STATE_OFF) {
          op_ = env_.mirror_apb_op(GDV_MIRROR_REG_CTRL, true, GDV_MIRROR_CTRL_EN);
          ++enables;
        } else if (blind && state == GDV_MIRROR_STATE_SYNC) {
          op_ = env_.mirror_apb_op(GDV_MIRROR_REG_TIMEOUT, true, timeout_);
        }
      } else if (done->write && done->slverr) {
        ++refused;
      }
    }
    if (!op_ && now >= next_poll_) {
      op_ = env_.mirror_apb_op(GDV_MIRROR_REG_STATE, false, 0);
      next_poll_ = now + 50 + random.below(300);
    }
  }

  // the link answers again, comes up, and mirroring is left on
  void stop() {
    enabled = false;
    if (until_) end_event();
  }

 private:
  void start_event() {
    Random& random = env_.random;
    const uint64_t now = env_.cycle();
    kind_ = static_cast<int>(random.below(3));
    if (kind_ == 0) {
      // a hang shorter or longer than the timeout, of one ID or of all
      id_ = random.chance(0.3) ? -1 : static_cast<int>(random.below(kHosts));
      env_.link->hang(id_, now);
      until_ = now + (random.chance(0.5) ? random.range(100, timeout_ / 2) : random.range(timeout_ + 200, 2 * timeout_));
      ++hangs;
    } else if (kind_ == 1) {
      env_.set_mirror_link(false);
      until_ = now + random.range(2, 600);
      ++drops;
    } else {
      if (op_) return;
      op_ = env_.mirror_apb_op(GDV_MIRROR_REG_CTRL, true, 0);
      disabled_ = true;
      until_ = now + random.range(50, 3000);
      ++disables;
    }
  }

  void end_event() {
    if (kind_ == 0) env_.link->release(id_);
    if (kind_ == 1) env_.set_mirror_link(true);
    if (kind_ == 2) disabled_ = false;
    until_ = 0;
  }

  Env& env_;
  uint32_t timeout_;
  ApbOpPtr op_;
  uint64_t next_poll_ = 0;
  uint64_t until_ = 0;
  int kind_ = 0;
  int id_ = -1;
  bool disabled_ = false;
  uint32_t last_state_ = GDV_MIRROR_STATE_SYNC;
};

std::string test_mirror_random(TestRun& run, Env& env) {
  env.start();
  for (int host = 0; host < kHosts; ++host) {
    map_windows(env, host, 5);
    WindowSetup shared;
    shared.base = window_base(host, kSharedWindow);
    shared.size_log2 = kWindowSizeLog2;
    shared.xlat = kShared;
    shared.group = 1;
    env.map_window(host, kSharedWindow, shared);
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, static_cast<uint16_t>(env.random.below(64)));
  }
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;
  env.fabric->b_error = 0.002;
  env.link->b_error = 0.002;
  env.link->aw_ready = 0.8;
  env.link->w_ready = 0.85;
  for (int host = 0; host < kHosts; ++host) {
    env.host[host]->b_ready = 0.9;
    env.host[host]->w_gap = 0.1;
  }
  const uint32_t timeout = 3000;
  std::string result = enable_mirror(env, static_cast<uint32_t>(env.random.below(0x1000)), timeout);
  if (!result.empty()) return result;

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  std::vector<std::unique_ptr<SharedWriter>> shared;
  for (int host = 0; host < kHosts; ++host) {
    traffic.push_back(std::make_unique<RandomTraffic>(env, host, 5, 1500));
    traffic.back()->clear_percent = 2;
    shared.push_back(std::make_unique<SharedWriter>(env, host));
  }
  Disturber disturber(env, timeout);
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
    for (auto& source : shared) source->top_up();
    disturber.step();
  };
  if (!env.run_until([&] {
        return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
      }, 2000000))
    return stuck(env, "random traffic did not finish");
  for (auto& source : shared) source->enabled = false;
  disturber.stop();
  if (!env.run_until([&] { return env.idle(); }, 100000)) return stuck(env, "ports did not drain");
  env.on_cycle = nullptr;
  run.figures.push_back("hangs " + std::to_string(disturber.hangs) + ", link drops " + std::to_string(disturber.drops) +
                        ", EN cleared " + std::to_string(disturber.disables) + ", breaks seen " +
                        std::to_string(disturber.breaks_seen) + ", RESUME " + std::to_string(disturber.resumes) +
                        ", EN set " + std::to_string(disturber.enables) + ", refused " +
                        std::to_string(disturber.refused) + ", MIRROR_MISSED " +
                        std::to_string(env.mirror_read(GDV_MIRROR_REG_MISSED)) + ", MIRROR_HELD " +
                        std::to_string(env.mirror_read(GDV_MIRROR_REG_HELD)));
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x4321);
  return finish(env);
}

// the engine's model and its scoreboard see every port event of these tests
template <std::string (*Body)(TestRun&, Env&)>
std::string with_env(TestRun& run) {
  std::unique_ptr<model::MirrorModel> mirror_model = model::make_mirror_model();
  Env env(run.seed, run.argc, run.argv);
  MirrorScoreboard board(env.fabric->image(), env.link->image(), *mirror_model);
  env.attach_model(mirror_model.get());
  env.attach_model(&board);
  const std::string result = Body(run, env);
  if (!result.empty() && !env.error().empty()) return env.error();
  return result;
}

}  // namespace

const std::vector<TestEntry>& mirror_system_tests() {
  static const std::vector<TestEntry> tests = {
      {"mirror_smoke", with_env<test_mirror_smoke>},
      {"perf_mirror_throughput", test_perf_mirror_throughput},
      {"perf_mirror_isolation", test_perf_mirror_isolation},
      {"drain_mirror_load", with_env<test_drain_mirror_load>},
      {"drain_mirror_hang", with_env<test_drain_mirror_hang>},
      {"mirror_host_link_down", with_env<test_mirror_host_link_down>},
      {"mirror_reset_midtraffic", with_env<test_mirror_reset_midtraffic>},
      {"mirror_random", with_env<test_mirror_random>},
  };
  return tests;
}

}  // namespace gdv
