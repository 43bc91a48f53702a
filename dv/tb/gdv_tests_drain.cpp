#include <algorithm>
#include <cstdio>

#include "../../include/gdv_drain_regs.h"
#include "gdv_env.h"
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

constexpr uint32_t kStart = GDV_DRAIN_CMD_START;
constexpr uint32_t kRelease = GDV_DRAIN_CMD_RELEASE;
constexpr uint32_t kGatherCycles = 19;

// a level held at the edge ending cycle first is synchronized two cycles later and passes the filter after it
uint64_t filtered_rise(uint64_t first, uint32_t filter) { return first + 2 + std::max<uint32_t>(filter, 1); }

// cycle in which an APB write submitted now completes, with no gap and PREADY in the first access cycle
uint64_t apb_completion(const Env& env) { return env.cycle() + 1; }

std::string state_name(uint32_t state) {
  static const char* const names[] = {"IDLE", "QUIESCE", "GATHER", "LOG", "DONE", "RELEASE", "6", "7"};
  return names[GDV_DRAIN_STATE_STATE(state)];
}

// every host with windows 0-3 persistent in groups 0-3 and 4-5 plain, groups set up, then the sequencer
std::string bring_up(Env& env, const DrainSetup& setup, int windows = 6, uint16_t coalesce = 0) {
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, windows);
  if (windows > 0) {
    for (int host = 0; host < kHosts; ++host) {
      for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, coalesce);
    }
  }
  env.drain_configure(setup);
  return env.error();
}

// one drain as the ports showed it
struct Drain {
  uint64_t t0 = 0;
  bool acked = false;
  uint64_t ack = 0;
  uint64_t done = 0;
  bool ok = false;
  DrainLog log{};
};

Drain observed(Env& env, const DrainSetup& setup) {
  Drain drain;
  drain.t0 = env.drain.request_rise;
  // an acknowledge counts only within DRAIN_LIMIT cycles of the request
  drain.acked =
      env.drain.ack_seen && env.drain.ack_rise >= drain.t0 && env.drain.ack_rise - drain.t0 < setup.drain_limit;
  drain.ack = drain.acked ? env.drain.ack_rise : 0;
  drain.done = env.power_controller.done_cycle;
  drain.ok = env.power_controller.ok_at_done;
  drain.log = env.read_drain_log(setup.log_addr);
  return drain;
}

// fields of the log that a test knows, with a negative value left unchecked
struct LogExpect {
  uint32_t id = 0;
  uint32_t count = 1;
  uint32_t causes = GDV_DRAIN_LOG_FLAG_CAUSE_START;
  bool clean = true;
  int64_t ack_time = -1;
  int64_t quiesce_time = -1;
  int64_t errors = 0;
  int64_t trackers = 0;
  int64_t busy = 0;
  std::array<int64_t, 16> seq{};
};

std::string check_log(const DrainLog& log, const LogExpect& expect) {
  auto word = [&](unsigned index, uint64_t value, const char* name) -> std::string {
    if (log[index] == value) return {};
    return std::string("log ") + name + " (word " + std::to_string(index) + ") reads " + hex(log[index]) +
           ", expected " + hex(value);
  };
  std::string error;
  auto keep = [&](const std::string& text) {
    if (error.empty()) error = text;
  };
  keep(word(GDV_DRAIN_LOG_WORD_SIGNATURE, GDV_DRAIN_LOG_SIGNATURE, "signature"));
  keep(word(GDV_DRAIN_LOG_WORD_ID, expect.id, "DRAIN_LOG_ID"));
  keep(word(GDV_DRAIN_LOG_WORD_COUNT, expect.count & 0xFFFF, "drain count"));

  const uint32_t errors_word = log[GDV_DRAIN_LOG_WORD_ERRORS];
  const bool protect = expect.clean && (expect.errors < 0 ? (errors_word >> 16) == 0 : (expect.errors >> 16) == 0);
  const uint32_t flags = expect.causes | (expect.clean ? GDV_DRAIN_LOG_FLAG_CLEAN : GDV_DRAIN_LOG_FLAG_TIMEOUT) |
                         (protect ? GDV_DRAIN_LOG_FLAG_PROTECTED : 0);
  keep(word(GDV_DRAIN_LOG_WORD_FLAGS, flags, "causes and status"));
  if (expect.clean && expect.ack_time >= 0)
    keep(word(GDV_DRAIN_LOG_WORD_ACK_TIME, uint64_t(expect.ack_time), "acknowledge time"));
  if (!expect.clean) keep(word(GDV_DRAIN_LOG_WORD_ACK_TIME, GDV_DRAIN_TIME_NONE, "acknowledge time"));
  if (expect.quiesce_time >= 0)
    keep(word(GDV_DRAIN_LOG_WORD_QUIESCE_TIME, uint64_t(expect.quiesce_time), "quiesce time"));
  if (expect.clean && log[GDV_DRAIN_LOG_WORD_ACK_TIME] != log[GDV_DRAIN_LOG_WORD_QUIESCE_TIME])
    keep("log of a clean drain has acknowledge time " + hex(log[GDV_DRAIN_LOG_WORD_ACK_TIME]) + " and quiesce time " +
         hex(log[GDV_DRAIN_LOG_WORD_QUIESCE_TIME]));
  if (expect.errors >= 0) keep(word(GDV_DRAIN_LOG_WORD_ERRORS, uint64_t(expect.errors), "error bits"));
  if (expect.trackers >= 0) keep(word(GDV_DRAIN_LOG_WORD_TRACKERS, uint64_t(expect.trackers), "trackers in use"));
  if (expect.busy >= 0) keep(word(GDV_DRAIN_LOG_WORD_BUSY, uint64_t(expect.busy), "busy bits"));
  if ((log[GDV_DRAIN_LOG_WORD_BUSY] >> 4) != 0)
    keep(word(GDV_DRAIN_LOG_WORD_BUSY, log[GDV_DRAIN_LOG_WORD_BUSY] & 0xF, "busy bits"));
  for (unsigned index = 9; index < 16; ++index) keep(word(index, 0, "reserved word"));
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) {
      const int entry = host * 4 + group;
      const uint32_t seq = log[GDV_DRAIN_LOG_WORD_SEQ(host, group)];
      const std::string name = "GRP_SEQ of host " + std::to_string(host) + " group " + std::to_string(group);
      if (expect.seq[entry] >= 0)
        keep(word(GDV_DRAIN_LOG_WORD_SEQ(host, group), uint64_t(expect.seq[entry]), name.c_str()));
      // after an acknowledged quiesce every flush has completed
      if (expect.clean && (seq & 0xFFFF) != (seq >> 16))
        keep("log of a clean drain shows " + name + " " + hex(seq) + " with a flush not completed");
    }
  }
  return error;
}

// the log burst on the log port, against the rules for AW and W
std::string check_log_burst(const MemWrite& write, const DrainSetup& setup, uint32_t count) {
  if (!write.log) return "log burst not from the log port";
  if (write.addr != (setup.log_addr & ~uint64_t{GDV_DRAIN_LOG_BYTES - 1}))
    return "log AWADDR " + hex(write.addr) + ", expected " + hex(setup.log_addr & ~uint64_t{127});
  if (write.len != 1) return "log AWLEN " + std::to_string(write.len) + ", expected 1";
  if (!write.persistent) return "log AWUSER not persistent";
  if (write.id != (count & 0xF))
    return "log AWID " + std::to_string(write.id) + ", expected " + std::to_string(count & 0xF);
  if (write.bytes.size() != GDV_DRAIN_LOG_BYTES)
    return "log burst wrote " + std::to_string(write.bytes.size()) + " bytes, not all 128 strobes set";
  return {};
}

// timing of a drain from the sequence: gather after the quiesce, the log offered after the gather, done after the B
std::string check_timing(Env& env, const Drain& drain, const DrainSetup& setup, bool clean, uint32_t count = 1) {
  const uint64_t quiesce_end = clean ? drain.ack : drain.t0 + setup.drain_limit;
  const uint64_t log_first = quiesce_end + 1 + kGatherCycles;
  if (!setup.log) {
    if (drain.done != log_first)
      return "drain_done rose" + at(drain.done) + ", expected" + at(log_first) + " with logging disabled";
    return {};
  }
  if (env.drain.log_offer != log_first)
    return "log AW first offered" + at(env.drain.log_offer) + ", expected" + at(log_first);
  for (const MemWrite& response : env.drain.log_responses) {
    if (response.b_cycle < log_first || response.b_cycle >= log_first + setup.log_limit || response.id != (count & 0xF))
      continue;
    if (drain.done != response.b_cycle + 1)
      return "drain_done rose" + at(drain.done) + ", expected the cycle after the log B" + at(response.b_cycle);
    return {};
  }
  if (drain.done != log_first + setup.log_limit + 1)
    return "drain_done rose" + at(drain.done) + " with no log B in time, expected" +
           at(log_first + setup.log_limit + 1);
  return {};
}

// registers of a drain in DONE, against the ports
std::string check_done_registers(Env& env, const Drain& drain, uint32_t count, uint32_t status, uint32_t causes,
                                 bool clean) {
  const uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
  const uint32_t expected_state = GDV_DRAIN_STATE_DONE | GDV_DRAIN_STATE_REQUEST |
                                  (env.quiesce_ack() ? GDV_DRAIN_STATE_ACK : 0) | GDV_DRAIN_STATE_DONE_OUT |
                                  (drain.ok ? GDV_DRAIN_STATE_OK_OUT : 0) |
                                  ((causes & GDV_DRAIN_LOG_FLAG_CAUSE_PF) ? GDV_DRAIN_STATE_CAUSE_PF : 0) |
                                  ((causes & GDV_DRAIN_LOG_FLAG_CAUSE_START) ? GDV_DRAIN_STATE_CAUSE_START : 0) |
                                  (clean ? GDV_DRAIN_STATE_CLEAN : 0);
  const uint32_t mask = ~(GDV_DRAIN_STATE_FILTERED | GDV_DRAIN_STATE_SYNCED);
  if ((state & mask) != expected_state)
    return "DRAIN_STATE reads " + hex(state) + " in DONE, expected " + hex(expected_state) +
           " outside the warning bits";
  const uint32_t read_count = env.drain_read(GDV_DRAIN_REG_COUNT);
  if (read_count != (count & 0xFFFF))
    return "DRAIN_COUNT reads " + std::to_string(read_count) + ", expected " + std::to_string(count);
  const uint32_t read_status = env.drain_read(GDV_DRAIN_REG_STATUS) & 0xF;
  if (read_status != status)
    return "DRAIN_STATUS reads " + hex(read_status) + " in its drain bits, expected " + hex(status);
  const uint32_t ack_time = env.drain_read(GDV_DRAIN_REG_ACK_TIME);
  const uint32_t expected_ack = clean ? static_cast<uint32_t>(drain.ack - drain.t0) : GDV_DRAIN_TIME_NONE;
  if (ack_time != expected_ack) return "DRAIN_ACK_TIME reads " + hex(ack_time) + ", expected " + hex(expected_ack);
  const uint32_t done_time = env.drain_read(GDV_DRAIN_REG_DONE_TIME);
  if (done_time != drain.done - drain.t0)
    return "DRAIN_DONE_TIME reads " + std::to_string(done_time) + ", expected " + std::to_string(drain.done - drain.t0);
  return env.error();
}

// RELEASE accepted, then the request, done and ok low from the next cycle and the sequencer back to idle
std::string release(Env& env) {
  ApbOpPtr op = env.drain_command(kRelease);
  if (!env.error().empty()) return env.error();
  const uint64_t accepted = env.cycle() - 1;
  if (op->slverr) return "RELEASE got PSLVERR" + at(accepted);
  env.run(1);
  if (env.quiesce_request() || env.power_controller.done || env.power_controller.ok)
    return "request, drain_done or drain_ok still high in the cycle after RELEASE" + at(accepted);
  if (env.drain.request_fall != accepted + 1)
    return "quiesce request fell" + at(env.drain.request_fall) + " after RELEASE" + at(accepted);
  if (!env.wait_drain_idle()) return env.error();
  return {};
}

// warning cleared and passed out of the filter, then RELEASE
std::string power_back_and_release(Env& env) {
  env.power_restore();
  env.run(8);
  return release(env);
}

std::string start_drain(Env& env, uint64_t* trigger = nullptr) {
  ApbOpPtr op = env.drain_command(kStart);
  if (!env.error().empty()) return env.error();
  if (op->slverr) return "START got PSLVERR" + at(env.cycle() - 1);
  if (trigger) *trigger = env.cycle() - 1;
  return {};
}

void figure_times(TestRun& run, const Drain& drain) {
  const uint64_t trigger = drain.t0 - 1;
  run.figures.push_back("cycles from trigger to acknowledge " +
                        (drain.acked ? std::to_string(drain.ack - trigger) : std::string("none")) + ", to done " +
                        std::to_string(drain.done - trigger) + " (no target)");
}

// back-to-back writes of one host to fresh addresses of one window, kept for the snapshot check
class Writer {
 public:
  Writer(Env& env, int host, int window, uint64_t bytes = 256, uint64_t offset = 0)
      : env_(env), host_(host), window_(window), bytes_(bytes), offset_(offset) {}

  size_t depth = 8;
  bool enabled = true;
  std::vector<OpPtr> writes;

  void top_up() {
    while (enabled && env_.host[host_]->outstanding() < depth && next_ < kBlocks) {
      const uint64_t addr = window_base(host_, window_) + next_ * 256 + offset_;
      writes.push_back(
          env_.host_write(host_, static_cast<uint32_t>(next_ % 4), addr, random_bytes(env_.random, bytes_)));
      ++next_;
    }
  }

 private:
  // one 256-byte block of the 1 MiB window per write, so no address is written twice
  static constexpr uint64_t kBlocks = 4000;

  Env& env_;
  int host_;
  int window_;
  uint64_t bytes_;
  uint64_t offset_;
  uint64_t next_ = 0;
};

// persistent writes accepted by cycle last, each byte looked up in the snapshot at done. The tests that use it
// fail no memory B of these writes.
std::string check_in_snapshot(Env& env, int host, const std::vector<OpPtr>& writes, uint64_t last,
                              uint64_t* bytes = nullptr) {
  const PersistImage& image = env.fabric->snapshot();
  for (const OpPtr& op : writes) {
    if (!op->accepted || op->accept_cycle > last || op->bresp != Resp::okay) continue;
    const int window = static_cast<int>((op->addr - window_base(host, 0)) >> 32);
    if (window < 0 || window > 3) continue;
    const uint64_t memory = window_xlat(host, window) + (op->addr - window_base(host, window));
    const uint64_t first = op->addr & 31;
    for (size_t lane = first; lane < op->data.size(); ++lane) {
      if (!((op->strb[lane / 32] >> (lane % 32)) & 1)) continue;
      uint8_t value = 0;
      const uint64_t addr = memory - first + lane;
      if (!image.read(addr, &value, nullptr))
        return "host " + std::to_string(host) + " write to " + hex(op->addr) + " accepted" + at(op->accept_cycle) +
               " has byte " + hex(addr) + " missing from the snapshot at done";
      if (value != op->data[lane])
        return "host " + std::to_string(host) + " write to " + hex(op->addr) + " has byte " + hex(addr) +
               " changed in the snapshot at done";
      if (bytes) ++*bytes;
    }
  }
  return {};
}

// a drain with no host traffic: the whole sequence, its registers, the log, the snapshot and the release
std::string test_drain_idle(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.log_id = 0x1D1E0001u;
  setup.power_fail = false;
  setup.irq_enable = GDV_DRAIN_STATUS_DONE;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;

  if (GDV_DRAIN_STATE_STATE(env.drain_read(GDV_DRAIN_REG_STATE)) != GDV_DRAIN_STATE_IDLE) return "not IDLE after reset";
  uint64_t trigger = 0;
  if (!(result = start_drain(env, &trigger)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  const Drain drain = observed(env, setup);
  figure_times(run, drain);

  if (drain.t0 != trigger + 1) return "quiesce request rose" + at(drain.t0) + " after START" + at(trigger);
  if (!drain.acked) return "no acknowledge from an idle bridge";
  if (drain.ack < drain.t0 + 2 || drain.ack > drain.t0 + 5)
    return "acknowledge of an idle bridge" + at(drain.ack) + ", request" + at(drain.t0) + ", expected 2 to 5 cycles";
  if (!drain.ok) return "drain_ok low after a clean idle drain";
  if (!(result = check_timing(env, drain, setup, true)).empty()) return result;
  if (env.drain.log_writes.size() != 1 || env.drain.log_responses.size() != 1)
    return std::to_string(env.drain.log_writes.size()) + " log bursts, expected one";
  if (!(result = check_log_burst(env.drain.log_writes.front(), setup, 1)).empty()) return result;
  if (env.drain.log_responses.front().resp != Resp::okay) return "log B not OKAY";

  LogExpect expect;
  expect.id = setup.log_id;
  expect.ack_time = static_cast<int64_t>(drain.ack - drain.t0);
  expect.quiesce_time = expect.ack_time;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (env.fabric->snapshots() != 1) return std::to_string(env.fabric->snapshots()) + " snapshots, expected one at done";
  if (env.snapshot_drain_log(setup.log_addr) != drain.log) return "snapshot at done lacks the log";

  if (!(result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_START, true))
           .empty())
    return result;

  // interrupt: DONE reads 1 from the cycle after the first DONE cycle, and drain_irq follows a cycle later
  if (env.drain.irq_rise != drain.done + 2)
    return "drain_irq rose" + at(env.drain.irq_rise) + ", first DONE cycle" + at(drain.done);
  env.drain_write(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_DONE);
  const uint64_t cleared = env.cycle() - 1;
  env.run(3);
  if (env.drain_irq()) return "drain_irq still high after DONE was cleared";
  if (env.drain.irq_fall != cleared + 2)
    return "drain_irq fell" + at(env.drain.irq_fall) + " after the clear" + at(cleared);
  if (env.drain_read(GDV_DRAIN_REG_STATUS) != 0) return "DRAIN_STATUS not clear after writing 1 to DONE";

  if (!(result = release(env)).empty()) return result;
  if (env.drain.ack_fall != env.drain.request_fall + 1)
    return "acknowledge fell" + at(env.drain.ack_fall) + ", request" + at(env.drain.request_fall);
  const uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
  const uint32_t expected_state = GDV_DRAIN_STATE_CAUSE_START | GDV_DRAIN_STATE_CLEAN;
  if (state != expected_state)
    return "DRAIN_STATE reads " + hex(state) + " in IDLE after the drain, expected " + hex(expected_state);
  return finish(env);
}

std::string test_drain_log_disabled(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.log = false;
  setup.log_id = 0x0FF10001u;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;
  const DrainLog before = env.read_drain_log(setup.log_addr);

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  const Drain drain = observed(env, setup);
  if (!drain.acked) return "no acknowledge from an idle bridge";
  if (!drain.ok) return "drain_ok low with logging disabled after a clean drain";
  if (!(result = check_timing(env, drain, setup, true)).empty()) return result;
  if (!env.drain.log_writes.empty() || env.drain.log_offer != 0) return "log burst written with LOG_EN clear";
  if (env.read_drain_log(setup.log_addr) != before) return "log memory changed with LOG_EN clear";
  if (!(result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_START, true))
           .empty())
    return result;
  if (!(result = release(env)).empty()) return result;
  return finish(env);
}

// two drains, the second after a new DRAIN_LOG_ID, into the same place
std::string test_drain_log_ids(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.log_id = 0xB0070001u;
  setup.filter = 4;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  Drain first = observed(env, setup);
  LogExpect expect;
  expect.id = setup.log_id;
  if (!(result = check_log(first.log, expect)).empty()) return "first drain: " + result;
  if (!(result = check_log_burst(env.drain.log_writes.back(), setup, 1)).empty()) return "first drain: " + result;
  if (!(result = release(env)).empty()) return result;

  // next boot's identifier, then a power-fail drain
  env.drain_write(GDV_DRAIN_REG_LOG_ID, 0xB0070002u);
  const uint64_t power = env.cycle() + 5;
  env.power.fail(power);
  if (!env.wait_drain_done(5000)) return env.error();
  Drain second = observed(env, setup);
  if (second.t0 != filtered_rise(power, setup.filter) + 1)
    return "power-fail drain requested" + at(second.t0) + ", warning from the edge of cycle " + std::to_string(power) +
           " with a filter of " + std::to_string(setup.filter);
  expect.id = 0xB0070002u;
  expect.count = 2;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_PF;
  if (!(result = check_log(second.log, expect)).empty()) return "second drain: " + result;
  if (env.drain.log_writes.size() != 2)
    return std::to_string(env.drain.log_writes.size()) + " log bursts after two drains";
  if (!(result = check_log_burst(env.drain.log_writes.back(), setup, 2)).empty()) return "second drain: " + result;
  if (!(result = check_done_registers(env, second, 2, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_PF, true))
           .empty())
    return result;

  // RELEASE is refused while the warning is held
  ApbOpPtr refused = env.drain_command(kRelease);
  if (!refused->slverr) return "RELEASE accepted while the filtered warning is high with PF_EN set";
  if (!env.quiesce_request()) return "request fell after a refused RELEASE";
  if (!(result = power_back_and_release(env)).empty()) return result;
  return finish(env);
}

// pulses up to one cycle shorter than the filter are glitches, one of exactly the filter length is a warning
std::string test_drain_glitch(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.filter = 8;
  setup.irq_enable = GDV_DRAIN_STATUS_GLITCH;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;

  uint32_t glitches = 0;
  env.power_pulse(0, 3);
  env.run(20);
  for (uint32_t length = 1; length < setup.filter; ++length) {
    env.power_pulse(length, 3);
    ++glitches;
    env.run(length + 20);
    if (!env.error().empty()) return env.error();
  }
  if (env.drain.requests != 0) return "a pulse shorter than DRAIN_FILTER started a drain";
  uint32_t count = env.drain_read(GDV_DRAIN_REG_GLITCH_COUNT);
  if (count != glitches)
    return "DRAIN_GLITCH_COUNT reads " + std::to_string(count) + " after " + std::to_string(glitches) + " glitches";
  if (env.drain_read(GDV_DRAIN_REG_STATUS) != GDV_DRAIN_STATUS_GLITCH) return "DRAIN_STATUS does not show GLITCH alone";
  if (!env.drain_irq()) return "drain_irq low with GLITCH and its enable set";
  env.drain_write(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_GLITCH);
  env.run(2);
  if (env.drain_irq()) return "drain_irq high after GLITCH was cleared";

  // exactly the filter length passes, with a filtered warning of one cycle
  const uint64_t power = env.cycle() + 3;
  env.power.pulse(power, setup.filter);
  if (!env.wait_drain_done(5000)) return env.error();
  Drain drain = observed(env, setup);
  if (drain.t0 != filtered_rise(power, setup.filter) + 1)
    return "drain from a pulse of DRAIN_FILTER cycles requested" + at(drain.t0) + ", expected" +
           at(filtered_rise(power, setup.filter) + 1);
  if (env.drain_read(GDV_DRAIN_REG_GLITCH_COUNT) != glitches)
    return "a pulse of DRAIN_FILTER cycles counted as a glitch";
  LogExpect expect;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_PF;
  expect.id = setup.log_id;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (!(result = release(env)).empty()) return result;

  // a filter of 0 acts as 1
  env.drain_write(GDV_DRAIN_REG_FILTER, 0);
  const uint64_t short_power = env.cycle() + 3;
  env.power.pulse(short_power, 1);
  if (!env.wait_drain_done(5000)) return env.error();
  if (env.drain.request_rise != filtered_rise(short_power, 0) + 1)
    return "one-cycle pulse with DRAIN_FILTER 0 requested" + at(env.drain.request_rise) + ", expected" +
           at(filtered_rise(short_power, 0) + 1);
  if (!(result = release(env)).empty()) return result;
  count = env.drain_read(GDV_DRAIN_REG_GLITCH_COUNT);
  if (count != glitches) return "DRAIN_GLITCH_COUNT reads " + std::to_string(count) + " at the end";
  return finish(env);
}

// a warning with PF_EN clear starts nothing, START still drains, and setting PF_EN under the warning drains at once
std::string test_drain_pf_disabled(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.filter = 6;
  setup.irq_enable = GDV_DRAIN_STATUS_PF_IGNORED;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;

  const uint64_t power = env.cycle();
  env.power_fail();
  env.run(40);
  if (env.drain.requests != 0) return "warning with PF_EN clear started a drain";
  uint32_t status = env.drain_read(GDV_DRAIN_REG_STATUS);
  if (status != GDV_DRAIN_STATUS_PF_IGNORED) return "DRAIN_STATUS reads " + hex(status) + ", expected PF_IGNORED";
  if (env.drain.irq_rise != filtered_rise(power, setup.filter) + 2)
    return "drain_irq rose" + at(env.drain.irq_rise) + ", filtered warning" + at(filtered_rise(power, setup.filter));
  uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
  if (!(state & GDV_DRAIN_STATE_FILTERED) || !(state & GDV_DRAIN_STATE_SYNCED))
    return "DRAIN_STATE reads " + hex(state) + " under a held warning";

  // a longer filter written under the warning leaves the filtered warning high
  env.drain_write(GDV_DRAIN_REG_FILTER, 1000);
  setup.filter = 1000;
  env.run(20);
  if (!(env.drain_read(GDV_DRAIN_REG_STATE) & GDV_DRAIN_STATE_FILTERED))
    return "filtered warning fell when DRAIN_FILTER was written under it";

  // START under the warning has only its own cause
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  Drain drain = observed(env, setup);
  LogExpect expect;
  expect.id = setup.log_id;
  if (!(result = check_log(drain.log, expect)).empty()) return result;

  // a warning that passes the filter in DONE with PF_EN clear sets PF_IGNORED there, and RELEASE is allowed
  env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);
  env.power_restore();
  env.run(10);
  env.power_fail();
  env.run(setup.filter + 20);
  status = env.drain_read(GDV_DRAIN_REG_STATUS);
  if (status != (GDV_DRAIN_STATUS_PF_IGNORED))
    return "DRAIN_STATUS reads " + hex(status) + " after a warning in DONE with PF_EN clear";
  if (!(result = release(env)).empty()) return result;

  // PF_EN set while the warning is high: a drain starts from IDLE
  env.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_PF_EN | GDV_DRAIN_CTRL_LOG_EN);
  const uint64_t written = env.cycle() - 1;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (drain.t0 != written + 2) return "PF_EN set" + at(written) + " under the warning, drain requested" + at(drain.t0);
  expect.count = 2;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_PF;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (!(result = power_back_and_release(env)).empty()) return result;
  return finish(env);
}

struct RegisterValue {
  uint8_t offset;
  uint32_t reset;
  uint32_t written;
  uint32_t read_back;
};

// register file: reset values, masks, refused accesses, and what is refused outside IDLE and DONE
std::string test_drain_registers(TestRun& run, Env& env) {
  env.start();
  map_windows(env, 1, 1);
  if (!env.error().empty()) return env.error();

  const std::vector<RegisterValue> values = {
      {GDV_DRAIN_REG_ID, GDV_DRAIN_ID, 0, GDV_DRAIN_ID},
      {GDV_DRAIN_REG_CTRL, 0, 0xFFFFFFFFu, 0x3},
      {GDV_DRAIN_REG_STATUS, 0, 0, 0},
      {GDV_DRAIN_REG_IRQ_EN, 0, 0xFFFFFFFFu, 0x3F},
      {GDV_DRAIN_REG_STATE, 0, 0xFFFFFFFFu, 0},
      {GDV_DRAIN_REG_FILTER, 16, 0xFFFFFFFFu, 0xFFFF},
      {GDV_DRAIN_REG_LIMIT, 0x100000, 0xFFFFFFFFu, GDV_DRAIN_LIMIT_MASK},
      {GDV_DRAIN_REG_LOG_LIMIT, 0x100000, 0xFFFFFFFFu, GDV_DRAIN_LIMIT_MASK},
      {GDV_DRAIN_REG_LOG_ADDR_LO, 0, 0xFFFFFFFFu, GDV_DRAIN_LOG_ADDR_LO_MASK},
      {GDV_DRAIN_REG_LOG_ADDR_HI, 0, 0xFFFFFFFFu, GDV_DRAIN_LOG_ADDR_HI_MASK},
      {GDV_DRAIN_REG_LOG_ID, 0, 0xFFFFFFFFu, 0xFFFFFFFFu},
      {GDV_DRAIN_REG_COUNT, 0, 0xFFFFFFFFu, 0},
      {GDV_DRAIN_REG_ACK_TIME, 0, 0xFFFFFFFFu, 0},
      {GDV_DRAIN_REG_DONE_TIME, 0, 0xFFFFFFFFu, 0},
      {GDV_DRAIN_REG_GLITCH_COUNT, 0, 0xFFFFFFFFu, 0},
  };
  for (const RegisterValue& value : values) {
    const uint32_t read = env.drain_read(value.offset);
    if (read != value.reset) return "register " + hex(value.offset) + " reads " + hex(read) + " after reset";
  }
  if (env.drain_read(GDV_DRAIN_REG_CMD) != 0) return "DRAIN_CMD does not read 0";

  // masks in IDLE, with the read-only registers ignoring the write without error
  for (const RegisterValue& value : values) {
    if (value.offset == GDV_DRAIN_REG_STATUS) continue;
    env.drain_write(value.offset, value.written);
    const uint32_t read = env.drain_read(value.offset);
    if (read != value.read_back)
      return "register " + hex(value.offset) + " reads " + hex(read) + " after writing " + hex(value.written);
  }
  env.drain_write(GDV_DRAIN_REG_CTRL, 0xFFFFFFFCu);
  if (env.drain_read(GDV_DRAIN_REG_CTRL) != 0) return "DRAIN_CTRL kept bits outside PF_EN and LOG_EN";
  if (!env.error().empty()) return env.error();

  // refused accesses
  struct Refused {
    uint8_t addr;
    bool write;
    uint8_t strb;
    const char* what;
  };
  const std::vector<Refused> refused = {
      {0x02, false, 0xF, "unaligned read"},          {0x19, true, 0xF, "unaligned write"},
      {0x40, false, 0xF, "read past the file"},      {0xFC, true, 0xF, "write past the file"},
      {0x2C, true, 0x7, "write with three strobes"}, {0x18, true, 0x0, "write without strobes"},
  };
  for (const Refused& access : refused) {
    auto op = std::make_shared<ApbOp>();
    op->addr = access.addr;
    op->write = access.write;
    op->wdata = 0x12345678u;
    op->strb = access.strb;
    env.drain_apb->submit(op);
    if (!env.run_until([&] { return op->done; }, 100)) return std::string(access.what) + " never completed";
    if (!op->slverr) return std::string(access.what) + " without PSLVERR";
  }
  if (env.drain_read(GDV_DRAIN_REG_LOG_ID) != 0xFFFFFFFFu || env.drain_read(GDV_DRAIN_REG_FILTER) != 0xFFFF)
    return "a refused write changed a register";
  if (!env.drain_command(kRelease)->slverr) return "RELEASE in IDLE without PSLVERR";
  if (!env.drain_command(kStart | kRelease)->slverr) return "DRAIN_CMD with both bits without PSLVERR";
  if (env.drain_command(0)->slverr) return "DRAIN_CMD with no bit got PSLVERR";
  env.run(10);
  if (env.drain.requests != 0) return "a refused or empty DRAIN_CMD started a drain";

  // a clean drain first, so that its measured time and clean bit are there to be replaced
  DrainSetup setup;
  setup.power_fail = false;
  env.drain_configure(setup);
  std::string result = start_drain(env);
  if (!result.empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  if (!(result = release(env)).empty()) return result;
  const uint32_t first_ack_time = env.drain_read(GDV_DRAIN_REG_ACK_TIME);
  if (!(env.drain_read(GDV_DRAIN_REG_STATE) & GDV_DRAIN_STATE_CLEAN)) return "clean bit not set after a clean drain";

  // quiesce held open by a write whose B is held
  bool hold = true;
  env.fabric->hold_b = [&](const MemWrite&) { return hold; };
  OpPtr write = env.host_write(1, 3, window_base(1, 0) + 0x100, random_bytes(env.random, 64));
  if (!env.run_until([&] { return write->done; }, 2000)) return stuck(env, "write not answered");
  if (!(result = start_drain(env)).empty()) return result;
  env.run(30);
  uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
  if (GDV_DRAIN_STATE_STATE(state) != GDV_DRAIN_STATE_QUIESCE)
    return "DRAIN_STATE shows " + state_name(state) + " with a B held, expected QUIESCE";
  if (state & GDV_DRAIN_STATE_CLEAN) return "DRAIN_STATE.clean set in QUIESCE";
  if (env.drain_read(GDV_DRAIN_REG_COUNT) != 2) return "DRAIN_COUNT does not show the new drain in QUIESCE";
  if (env.drain_read(GDV_DRAIN_REG_ACK_TIME) != first_ack_time)
    return "DRAIN_ACK_TIME changed before the quiesce ended";

  const std::vector<uint8_t> configuration = {
      GDV_DRAIN_REG_CTRL,        GDV_DRAIN_REG_FILTER,      GDV_DRAIN_REG_LIMIT, GDV_DRAIN_REG_LOG_LIMIT,
      GDV_DRAIN_REG_LOG_ADDR_LO, GDV_DRAIN_REG_LOG_ADDR_HI, GDV_DRAIN_REG_LOG_ID};
  auto refuse_configuration = [&](const char* when) -> std::string {
    for (uint8_t offset : configuration) {
      const uint32_t before = env.drain_read(offset);
      ApbOpPtr op = env.drain_apb_op(offset, true, ~before);
      if (!env.run_until([&] { return op->done; }, 100)) return "configuration write never completed";
      if (!op->slverr) return "configuration write to " + hex(offset) + " in " + when + " without PSLVERR";
      if (env.drain_read(offset) != before) return "refused configuration write changed " + hex(offset);
    }
    if (!env.drain_command(kStart)->slverr) return std::string("START in ") + when + " without PSLVERR";
    return env.error();
  };
  if (!(result = refuse_configuration("QUIESCE")).empty()) return result;
  if (!env.drain_command(kRelease)->slverr) return "RELEASE in QUIESCE without PSLVERR";
  env.drain_write(GDV_DRAIN_REG_IRQ_EN, GDV_DRAIN_STATUS_DONE);
  env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);
  if (!env.error().empty()) return env.error();

  hold = false;
  if (!env.wait_drain_done(5000)) return env.error();
  if (!(result = refuse_configuration("DONE")).empty()) return result;
  if (!env.drain_irq()) return "drain_irq low in DONE with its enable set in QUIESCE";
  if (!(result = release(env)).empty()) return result;
  env.drain_write(GDV_DRAIN_REG_LOG_ID, 0x600D0002u);
  if (env.drain_read(GDV_DRAIN_REG_LOG_ID) != 0x600D0002u) return "configuration write refused back in IDLE";
  return finish(env);
}

// a configuration write and a START in the cycle in which a warning triggers
std::string test_drain_trigger_collisions(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.filter = 5;
  setup.log_id = 0xC0111DE0u;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;

  // the trigger wins over DRAIN_LOG_ID written in its cycle
  uint64_t completion = env.cycle() + 40;
  uint64_t power = completion - 2 - setup.filter;
  env.power.fail(power);
  env.run_until([&] { return env.cycle() + 1 == completion; }, 100);
  ApbOpPtr write = env.drain_apb_op(GDV_DRAIN_REG_LOG_ID, true, 0xBAD0BAD0u);
  if (!env.run_until([&] { return write->done; }, 100)) return "DRAIN_LOG_ID write never completed";
  if (env.cycle() - 1 != completion)
    return "DRAIN_LOG_ID write completed" + at(env.cycle() - 1) + ", planned" + at(completion);
  if (!write->slverr) return "configuration write in the cycle of a trigger without PSLVERR";
  if (!env.wait_drain_done(5000)) return env.error();
  Drain drain = observed(env, setup);
  if (drain.t0 != completion + 1) return "drain requested" + at(drain.t0) + ", trigger" + at(completion);
  LogExpect expect;
  expect.id = setup.log_id;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_PF;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (!(result = power_back_and_release(env)).empty()) return result;
  if (env.drain_read(GDV_DRAIN_REG_LOG_ID) != setup.log_id) return "DRAIN_LOG_ID changed by the refused write";

  // START in the cycle of a trigger is one drain with both causes
  completion = env.cycle() + 40;
  power = completion - 2 - setup.filter;
  env.power.fail(power);
  env.run_until([&] { return env.cycle() + 1 == completion; }, 100);
  ApbOpPtr start = env.drain_apb_op(GDV_DRAIN_REG_CMD, true, kStart);
  if (!env.run_until([&] { return start->done; }, 100)) return "START never completed";
  if (start->slverr) return "START in the cycle of a warning trigger got PSLVERR";
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (drain.t0 != completion + 1) return "drain requested" + at(drain.t0) + ", trigger" + at(completion);
  expect.count = 2;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_PF | GDV_DRAIN_LOG_FLAG_CAUSE_START;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (env.drain.requests != 2) return std::to_string(env.drain.requests) + " drains, expected two";
  if (!(result = power_back_and_release(env)).empty()) return result;

  // a warning passing the filter in GATHER is a cause in the log, one passing it in LOG only in DRAIN_STATE
  env.drain_write(GDV_DRAIN_REG_LOG_LIMIT, 3000);
  setup.log_limit = 3000;
  env.fabric->log.b_latency_min = 1000;
  env.fabric->log.b_latency_max = 1000;
  if (!(result = start_drain(env)).empty()) return result;
  env.power_fail();
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  expect.count = 3;
  if (!(result = check_log(drain.log, expect)).empty()) return "warning in QUIESCE: " + result;
  if (!(result = power_back_and_release(env)).empty()) return result;

  if (!(result = start_drain(env)).empty()) return result;
  env.run(100);
  env.power_fail();
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  expect.count = 4;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_START;
  if (!(result = check_log(drain.log, expect)).empty()) return "warning in LOG: " + result;
  result = check_done_registers(env, drain, 4, GDV_DRAIN_STATUS_DONE,
                                GDV_DRAIN_LOG_FLAG_CAUSE_PF | GDV_DRAIN_LOG_FLAG_CAUSE_START, true);
  if (!result.empty()) return "warning in LOG: " + result;
  if (!(result = power_back_and_release(env)).empty()) return result;
  return finish(env);
}

// four hosts writing back-to-back 256-byte bursts with B after 300 to 800 ns, and a power-fail drain
std::string test_drain_load(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.log_id = 0x10AD0001u;
  std::string result = bring_up(env, setup, 1, 0);
  if (!result.empty()) return result;
  env.fabric->b_latency_min = (300000 + kClockPeriodPs - 1) / kClockPeriodPs;
  env.fabric->b_latency_max = 800000 / kClockPeriodPs;
  env.fabric->log.b_latency_min = env.fabric->b_latency_min;
  env.fabric->log.b_latency_max = env.fabric->b_latency_max;

  std::vector<std::unique_ptr<Writer>> writers;
  for (int host = 0; host < kHosts; ++host) writers.push_back(std::make_unique<Writer>(env, host, 0));
  env.on_cycle = [&] {
    for (auto& writer : writers) writer->top_up();
  };
  env.run(2000);
  const uint64_t beats_before = env.mem_w_beats;
  env.run(1000);
  const double utilization = static_cast<double>(env.mem_w_beats - beats_before) / 10.0;
  const uint64_t power = env.cycle();
  env.power_fail();
  if (!env.wait_drain_done(20000)) return env.error();
  const Drain drain = observed(env, setup);
  figure_times(run, drain);
  run.figures.push_back("memory W utilization over the 1000 cycles before the warning " +
                        format("%.1f%%", utilization));

  if (drain.t0 != filtered_rise(power, setup.filter) + 1) return "drain requested" + at(drain.t0);
  if (!drain.acked) return "quiesce under write load not acknowledged within DRAIN_LIMIT";
  if (!drain.ok) return "drain_ok low after a clean drain with no error";
  if (!(result = check_timing(env, drain, setup, true)).empty()) return result;
  LogExpect expect;
  expect.id = setup.log_id;
  expect.causes = GDV_DRAIN_LOG_FLAG_CAUSE_PF;
  expect.ack_time = static_cast<int64_t>(drain.ack - drain.t0);
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  uint64_t bytes = 0;
  for (int host = 0; host < kHosts; ++host) {
    if (!(result = check_in_snapshot(env, host, writers[host]->writes, drain.t0, &bytes)).empty()) return result;
  }
  run.figures.push_back("bytes of writes accepted before the drain point found in the snapshot " +
                        std::to_string(bytes));
  if (!(result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_PF, true)).empty())
    return result;

  // service resumes, every write accepted so far is answered, then the streams stop
  if (!(result = power_back_and_release(env)).empty()) return result;
  env.run(2000);
  for (auto& writer : writers) writer->enabled = false;
  env.on_cycle = nullptr;
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x51);
  return finish(env);
}

// flushes waiting for B, a held FLUSH_SYNC and a record waiting for GRP_COALESCE when the drain starts
std::string test_drain_flush_pending(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 4, 0);
  if (!result.empty()) return result;
  env.reg_write(0, GDV_HREG_GRP_COALESCE(1), 4000);

  uint64_t hold_until = ~uint64_t{0};
  env.fabric->hold_b = [&](const MemWrite& write) {
    return (write.addr == window_xlat(1, 2) + 0x3000 || write.addr == window_xlat(2, 3) + 0x5000) &&
           env.cycle() < hold_until;
  };
  env.host_write(0, 1, window_base(0, 1) + 0x1000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x11);
  env.host_write(1, 1, window_base(1, 2) + 0x3000, random_bytes(env.random, 256));
  env.reg_write(1, reg::kFlushReq, (2u << 16) | 0x22);
  env.host_write(2, 1, window_base(2, 3) + 0x5000, random_bytes(env.random, 256));
  OpPtr sync = env.reg_read(2, reg::kFlushSync + 4 * 3, 5);
  env.run(1200);
  if (!env.error().empty()) return env.error();
  if (env.scoreboard.records(0, 1) != 0) return "record of host 0 group 1 sent before its coalescing time";
  if (sync->done) return "FLUSH_SYNC answered while its write waits for B";

  if (!(result = start_drain(env)).empty()) return result;
  env.run(300);
  if (env.drain.ack_seen) return "quiesce acknowledged with two flushes still waiting for B";
  hold_until = env.cycle();
  if (!env.wait_drain_done(5000)) return env.error();
  const Drain drain = observed(env, setup);
  if (!drain.acked || !drain.ok) return "drain not clean after the held B were returned";
  if (!sync->done) return "FLUSH_SYNC not answered by the end of the drain";
  if (Env::read_word(sync) != 0x00010001u) return "FLUSH_SYNC returned " + hex(Env::read_word(sync));
  if (env.scoreboard.records(0, 1) != 0)
    return "record of host 0 group 1 sent before its coalescing time ran out, so it did not wait at the trigger";

  LogExpect expect;
  expect.id = setup.log_id;
  expect.seq[0 * 4 + 1] = 0x00010001;
  expect.seq[1 * 4 + 2] = 0x00010001;
  expect.seq[2 * 4 + 3] = 0x00010001;
  if (!(result = check_log(drain.log, expect)).empty()) return result;

  // the coalesced record still goes out with the request high
  if (!env.run_until([&] { return env.scoreboard.records(0, 1) == 1; }, 5000))
    return env.error().empty() ? "coalesced record never sent during the quiesce" : env.error();
  if (!env.quiesce_request()) return "request fell before RELEASE";
  if (env.scoreboard.last_record_status(0, 1) != 1) return "coalesced record does not show success";
  if (!(result = release(env)).empty()) return result;
  return finish(env);
}

// AW and AR handshakes in the cycle the request rises, a two-segment write with its beats after the drain point, and
// an AW presented one cycle later held until the release
std::string test_drain_handshake_edge(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 1, 0);
  if (!result.empty()) return result;
  env.host[0]->w_leads_aw = false;
  env.host[0]->w_gap = 0.85;
  env.host_write(1, 2, window_base(1, 0) + 0x600, random_bytes(env.random, 128));
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "setup write not finished");

  const uint64_t request = apb_completion(env) + 1;
  OpPtr edge_write;
  OpPtr edge_read;
  OpPtr late_write;
  env.on_cycle = [&] {
    if (env.cycle() == request) {
      edge_write = env.host_write(0, 6, window_base(0, 0) + 0x2080, random_bytes(env.random, 256));
      edge_read = env.host_read(1, 7, window_base(1, 0) + 0x600, 128);
    }
    if (env.cycle() == request + 1)
      late_write = env.host_write(2, 3, window_base(2, 0) + 0x40, random_bytes(env.random, 64));
  };
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  env.on_cycle = nullptr;
  const Drain drain = observed(env, setup);
  if (drain.t0 != request) return "request rose" + at(drain.t0) + ", planned" + at(request);
  if (!edge_write->accepted || edge_write->accept_cycle != request)
    return "idle host 0 did not take an AW in the request cycle, so the case was not reached";
  if (!edge_read->accepted || edge_read->accept_cycle != request)
    return "idle host 1 did not take an AR in the request cycle, so the case was not reached";
  if (late_write->accepted) return "AW presented after the drain point accepted" + at(late_write->accept_cycle);
  if (edge_write->beats_sent != 8) return "write accepted before the drain point did not send all its beats";
  if (!drain.acked) return "no acknowledge";
  const uint64_t last_b = env.scoreboard.host_write_b_cycle(0, edge_write->record);
  if (last_b == 0 || last_b >= drain.ack)
    return "acknowledge" + at(drain.ack) + " before the last memory B of the write accepted in the request cycle";
  if (!edge_read->done) return "read accepted in the request cycle not answered during the quiesce";
  if (!(result = check_in_snapshot(env, 0, {edge_write}, drain.t0)).empty()) return result;
  if (!drain.ok) return "drain_ok low";
  LogExpect expect;
  expect.id = setup.log_id;
  if (!(result = check_log(drain.log, expect)).empty()) return result;

  if (!(result = release(env)).empty()) return result;
  if (!env.wait_op(late_write)) return env.error();
  if (late_write->accept_cycle <= env.drain.request_fall)
    return "held AW accepted" + at(late_write->accept_cycle) + ", request fell" + at(env.drain.request_fall);
  return finish(env);
}

// a memory B held past DRAIN_LIMIT, with a flush waiting behind it, then a DRAIN_LIMIT of 0
std::string test_drain_timeout(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.drain_limit = 2000;
  setup.irq_enable = GDV_DRAIN_STATUS_TIMEOUT;
  std::string result = bring_up(env, setup, 4, 0);
  if (!result.empty()) return result;

  bool hold = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return hold && write.addr == window_xlat(1, 0) + 0x7000; };
  OpPtr write = env.host_write(1, 2, window_base(1, 0) + 0x7000, random_bytes(env.random, 256));
  env.reg_write(1, reg::kFlushReq, 0x0777);
  if (!env.wait_op(write)) return env.error();
  env.run(200);

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(setup.drain_limit + 2000)) return env.error();
  Drain drain = observed(env, setup);
  if (drain.acked) return "acknowledged with a memory B held";
  if (drain.ok) return "drain_ok high after a timeout";
  if (!(result = check_timing(env, drain, setup, false)).empty()) return result;
  LogExpect expect;
  expect.id = setup.log_id;
  expect.clean = false;
  expect.quiesce_time = setup.drain_limit;
  expect.trackers = 1 << 8;
  expect.seq[1 * 4 + 0] = 0x00000001;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE | GDV_DRAIN_STATUS_TIMEOUT,
                                GDV_DRAIN_LOG_FLAG_CAUSE_START, false);
  if (!result.empty()) return result;
  if (!env.drain_irq()) return "drain_irq low with TIMEOUT and its enable set";

  // the late acknowledge changes nothing
  hold = false;
  if (!env.run_until([&] { return env.quiesce_ack(); }, 3000)) return stuck(env, "no acknowledge after the B returned");
  env.run(10);
  const uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
  if ((state & GDV_DRAIN_STATE_CLEAN) || (state & GDV_DRAIN_STATE_OK_OUT) ||
      GDV_DRAIN_STATE_STATE(state) != GDV_DRAIN_STATE_DONE)
    return "DRAIN_STATE reads " + hex(state) + " (" + state_name(state) + ") after a late acknowledge";
  if (!(result = release(env)).empty()) return result;

  // a limit of 0 times out at once, even on an idle bridge
  env.drain_write(GDV_DRAIN_REG_LIMIT, 0);
  setup.drain_limit = 0;
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (drain.ok) return "drain_ok high after a DRAIN_LIMIT of 0";
  if (!(result = check_timing(env, drain, setup, false, 2)).empty()) return "DRAIN_LIMIT 0: " + result;
  expect.count = 2;
  expect.quiesce_time = 0;
  expect.trackers = 0;
  expect.seq[1 * 4 + 0] = 0x00010001;
  if (!(result = check_log(drain.log, expect)).empty()) return "DRAIN_LIMIT 0: " + result;
  if (!(result = release(env)).empty()) return result;

  // with a limit of 0, a write accepted in the request cycle is still seen in the log
  const uint64_t request = apb_completion(env) + 1;
  OpPtr edge;
  env.on_cycle = [&] {
    if (env.cycle() == request) edge = env.host_write(2, 4, window_base(2, 0) + 0x2000, random_bytes(env.random, 256));
  };
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  env.on_cycle = nullptr;
  drain = observed(env, setup);
  if (!edge->accepted || edge->accept_cycle != request)
    return "idle host 2 did not take an AW in the request cycle, so the case was not reached";
  if (GDV_DRAIN_LOG_TRACKERS(drain.log[GDV_DRAIN_LOG_WORD_TRACKERS], 2) == 0 &&
      !(drain.log[GDV_DRAIN_LOG_WORD_BUSY] & GDV_DRAIN_LOG_BUSY(2)))
    return "log of a DRAIN_LIMIT 0 drain shows neither trackers nor busy for the write accepted in the request cycle";
  expect.count = 3;
  expect.trackers = -1;
  expect.busy = -1;
  if (!(result = check_log(drain.log, expect)).empty()) return "write in the request cycle: " + result;
  if (!(result = release(env)).empty()) return result;

  // limits around the idle bridge's acknowledge time, so that one acknowledge rises in the cycle the limit runs out
  env.run(200);
  bool expiry_seen = false;
  for (uint32_t limit = 1; limit <= 8; ++limit) {
    env.drain_write(GDV_DRAIN_REG_LIMIT, limit);
    setup.drain_limit = limit;
    if (!(result = start_drain(env)).empty()) return result;
    if (!env.wait_drain_done(5000)) return env.error();
    drain = observed(env, setup);
    const std::string name = "DRAIN_LIMIT " + std::to_string(limit) + ": ";
    if (!env.drain.ack_seen) return name + "no acknowledge on an idle bridge";
    const bool at_expiry = env.drain.ack_rise == drain.t0 + limit;
    expiry_seen = expiry_seen || at_expiry;
    if (at_expiry && drain.ok) return name + "drain_ok high with the acknowledge in the expiry cycle";
    if (!(result = check_timing(env, drain, setup, drain.acked, 3 + limit)).empty()) return name + result;
    if (!(result = release(env)).empty()) return name + result;
  }
  if (!expiry_seen) return "no acknowledge rose in the cycle DRAIN_LIMIT ran out, so the case was not reached";
  return finish(env);
}

// one host keeps RREADY low with its reads filling its read trackers and its writes behind them in its stream
std::string test_drain_rready_held(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.drain_limit = 3000;
  std::string result = bring_up(env, setup, 1, 0);
  if (!result.empty()) return result;

  std::vector<std::unique_ptr<Writer>> writers;
  for (int host = 1; host < kHosts; ++host) writers.push_back(std::make_unique<Writer>(env, host, 0));
  env.on_cycle = [&] {
    for (auto& writer : writers) writer->top_up();
  };

  // reads of two segments each, one more than the host's 64 read trackers can hold, then writes
  env.host[0]->r_ready = 0.0;
  std::vector<OpPtr> reads;
  for (int index = 0; index < 33; ++index)
    reads.push_back(env.host_read(0, 4, window_base(0, 0) + 0x10080 + index * 0x200, 256));
  std::vector<OpPtr> held_writes;
  for (int index = 0; index < 4; ++index)
    held_writes.push_back(
        env.host_write(0, 5, window_base(0, 0) + 0x40000 + index * 256, random_bytes(env.random, 256)));
  if (!env.run_until([&] { return held_writes.front()->accepted; }, 5000))
    return stuck(env, "host 0 writes behind its reads never accepted, so the case was not reached");
  env.run(500);

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(setup.drain_limit + 3000)) return env.error();
  const Drain drain = observed(env, setup);
  if (drain.acked) return "quiesce acknowledged while host 0 holds writes behind its reads";
  if (drain.ok) return "drain_ok high after a timeout";
  LogExpect expect;
  expect.id = setup.log_id;
  expect.clean = false;
  expect.quiesce_time = setup.drain_limit;
  expect.trackers = -1;
  expect.busy = GDV_DRAIN_LOG_BUSY(0);
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  for (int host = 1; host < kHosts; ++host) {
    if (!(result = check_in_snapshot(env, host, writers[host - 1]->writes, drain.t0)).empty()) return result;
    if (GDV_DRAIN_LOG_TRACKERS(drain.log[GDV_DRAIN_LOG_WORD_TRACKERS], host) != 0)
      return "log shows write trackers of host " + std::to_string(host) + " in use after it finished";
  }
  result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE | GDV_DRAIN_STATUS_TIMEOUT,
                                GDV_DRAIN_LOG_FLAG_CAUSE_START, false);
  if (!result.empty()) return result;

  // the host takes its data, its writes follow, and service resumes after the release
  env.host[0]->r_ready = 1.0;
  for (const OpPtr& read : reads) {
    if (!env.wait_op(read, 20000)) return env.error();
  }
  if (!(result = release(env)).empty()) return result;
  for (auto& writer : writers) writer->enabled = false;
  env.on_cycle = nullptr;
  return finish(env);
}

// a flush whose write failed and whose record waits for GRP_COALESCE, before and after a GRP_ERR clear
std::string test_drain_error_after_clear(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 4, 0);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  env.reg_write(0, GDV_HREG_GRP_COALESCE(0), 8000);
  env.reg_write(0, GDV_HREG_GRP_COALESCE(1), 8000);
  std::vector<uint64_t> failing;
  env.fabric->fail_b = [&](const MemWrite& write) {
    return std::find(failing.begin(), failing.end(), write.addr) != failing.end();
  };
  auto wait_completed = [&](int group, uint32_t seq) {
    return env.run_until([&] { return (env.reg_read_wait(0, GDV_HREG_GRP_SEQ(group)) >> 16) == seq; }, 5000);
  };

  // group 0: the write fails, its flush completes with error, then the host clears GRP_ERR
  failing.push_back(window_xlat(0, 0) + 0x1000);
  env.host_write(0, 1, window_base(0, 0) + 0x1000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, 0x0001);
  if (!wait_completed(0, 1)) return stuck(env, "flush 1 of group 0 did not complete");
  env.reg_write(0, GDV_HREG_GRP_ERR(0), 1);
  if (!env.run_until([&] { return env.reg_read_wait(0, GDV_HREG_GRP_ERR(0)) == 0; }, 2000))
    return stuck(env, "GRP_ERR of group 0 not cleared with no flush pending");
  if (env.scoreboard.records(0, 0) != 0) return "record of group 0 sent before its coalescing time";

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  Drain drain = observed(env, setup);
  if (env.scoreboard.records(0, 0) != 0) return "record of group 0 sent before the drain ended";
  LogExpect expect;
  expect.id = setup.log_id;
  expect.errors = GDV_DRAIN_LOG_LAST_ERROR(0, 0);
  expect.seq[0] = 0x00010001;
  if (!(result = check_log(drain.log, expect)).empty()) return "group 0: " + result;
  if (!drain.ok) return "drain_ok low with the error covered by a flush and GRP_ERR cleared";
  if (!(result = release(env)).empty()) return result;

  // group 1: the host clears GRP_ERR, then a write fails and its flush completes with error
  env.reg_write(0, GDV_HREG_GRP_ERR(1), 1);
  env.run(50);
  failing.push_back(window_xlat(0, 1) + 0x2000);
  env.host_write(0, 2, window_base(0, 1) + 0x2000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x0002);
  if (!wait_completed(1, 1)) return stuck(env, "flush 1 of group 1 did not complete");
  if (env.scoreboard.records(0, 1) != 0) return "record of group 1 sent before its coalescing time";

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  expect.count = 2;
  expect.errors = GDV_DRAIN_LOG_LAST_ERROR(0, 0) | GDV_DRAIN_LOG_LAST_ERROR(0, 1) | GDV_DRAIN_LOG_ERROR_PENDING(0, 1);
  expect.seq[1] = 0x00010001;
  if (!(result = check_log(drain.log, expect)).empty()) return "group 1: " + result;
  if (drain.ok) return "drain_ok high with GRP_ERR of host 0 group 1 set";
  if (!(result = release(env)).empty()) return result;
  return finish(env);
}

// a write that fails after the last flush of its group
std::string test_drain_error_open_epoch(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 4, 0);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  env.fabric->fail_b = [&](const MemWrite& write) { return write.addr == window_xlat(2, 2) + 0x9000; };

  env.host_write(2, 1, window_base(2, 2) + 0x8000, random_bytes(env.random, 256));
  env.reg_write(2, reg::kFlushReq, (2u << 16) | 0x00AA);
  if (!env.run_until([&] { return env.scoreboard.records(2, 2) == 1; }, 5000))
    return stuck(env, "no record of the flush");
  OpPtr lost = env.host_write(2, 1, window_base(2, 2) + 0x9000, random_bytes(env.random, 256));
  if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(2, lost->record) != 0; }, 5000))
    return stuck(env, "failing write got no memory B");

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  const Drain drain = observed(env, setup);
  if (!drain.acked) return "no acknowledge";
  if (drain.ok) return "drain_ok high with a lost write that no flush covers";
  LogExpect expect;
  expect.id = setup.log_id;
  expect.errors = GDV_DRAIN_LOG_ERROR_PENDING(2, 2);
  expect.seq[2 * 4 + 2] = 0x00010001;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (!(result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_START, true))
           .empty())
    return result;
  if (!(result = release(env)).empty()) return result;

  // the next flush reports the error
  env.reg_write(2, reg::kFlushReq, (2u << 16) | 0x00AB);
  if (!env.run_until([&] { return env.scoreboard.records(2, 2) == 2; }, 5000))
    return stuck(env, "no record of the next flush");
  if (env.scoreboard.last_record_status(2, 2) != 2) return "flush after the lost write does not report error";
  return finish(env);
}

// the filtered warning rising at each cycle offset around an accepted or refused RELEASE
std::string test_drain_release_race(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.log = false;
  setup.filter = 4;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;

  uint32_t count = 0;
  for (int offset = -3; offset <= 6; ++offset) {
    const std::string name = "warning at offset " + std::to_string(offset) + ": ";
    if (!(result = start_drain(env)).empty()) return name + result;
    ++count;
    if (!env.wait_drain_done(2000)) return name + env.error();

    // RELEASE completes in cycle release_cycle, the filtered warning rises in release_cycle + offset
    const uint64_t release_cycle = env.cycle() + 20;
    env.power.fail(release_cycle + offset - 2 - setup.filter);
    env.run_until([&] { return env.cycle() + 1 == release_cycle; }, 100);
    ApbOpPtr op = env.drain_apb_op(GDV_DRAIN_REG_CMD, true, kRelease);
    if (!env.run_until([&] { return op->done; }, 100)) return name + "RELEASE never completed";
    if (env.cycle() - 1 != release_cycle) return name + "RELEASE completed" + at(env.cycle() - 1);

    if (offset <= 0) {
      if (!op->slverr) return name + "RELEASE accepted with the filtered warning high";
      env.run(20);
      if (!env.quiesce_request() || !env.power_controller.done) return name + "refused RELEASE ended the drain";
      if (!(result = power_back_and_release(env)).empty()) return name + result;
      continue;
    }
    if (op->slverr) return name + "RELEASE refused with the filtered warning low";
    if (!env.run_until([&] { return env.drain.requests == count + 1; }, 200))
      return name + "no drain after the warning rose" + at(release_cycle + offset) + " behind a RELEASE";
    ++count;
    if (env.drain.request_fall != release_cycle + 1) return name + "request fell" + at(env.drain.request_fall);
    const uint64_t trigger = std::max<uint64_t>(env.drain.ack_fall + 1, release_cycle + offset);
    if (env.drain.request_rise != trigger + 1)
      return name + "new drain requested" + at(env.drain.request_rise) + ", acknowledge fell" + at(env.drain.ack_fall) +
             ", so expected" + at(trigger + 1);
    if (!env.wait_drain_done(2000)) return name + env.error();
    const uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
    if (!(state & GDV_DRAIN_STATE_CAUSE_PF) || (state & GDV_DRAIN_STATE_CAUSE_START))
      return name + "DRAIN_STATE reads " + hex(state) + ", expected the power-fail cause alone";
    if (env.drain_read(GDV_DRAIN_REG_COUNT) != count) return name + "DRAIN_COUNT does not count the new drain";
    if (!(result = power_back_and_release(env)).empty()) return name + result;
  }
  return finish(env);
}

// a link-down of one host in mid-burst during the quiesce, with another host's plain writes in flight
std::string test_drain_link_down(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 6, 0);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;

  Writer cut(env, 1, 0);
  Writer plain(env, 2, 4);
  Writer steady(env, 3, 1);
  env.host[1]->w_leads_aw = false;
  env.host[1]->w_gap = 0.8;
  env.on_cycle = [&] {
    cut.top_up();
    plain.top_up();
    steady.top_up();
  };
  env.run(1500);
  OpPtr burst;
  if (!env.run_until(
          [&] {
            burst = env.host[1]->burst_in_progress();
            return burst && burst->accepted && burst->beats_sent < 4;
          },
          4000))
    return "no accepted burst of host 1 in progress";
  if (!(result = start_drain(env)).empty()) return result;
  env.run(2);
  if (burst->beats_sent > burst->len) return "burst finished before the link-down, so the case was not reached";
  env.set_link(1, false);
  env.run(40);
  env.set_link(1, true);
  if (!env.wait_drain_done(20000)) return env.error();
  const Drain drain = observed(env, setup);
  if (!drain.acked) return "quiesce not acknowledged after a link-down";
  if (drain.ok) return "drain_ok high after a persistent write was dropped";
  if (burst->bresp != Resp::slverr) return "write cut by the link-down did not get SLVERR";

  LogExpect expect;
  expect.id = setup.log_id;
  expect.errors = GDV_DRAIN_LOG_ERROR_PENDING(1, 0);
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  for (const OpPtr& op : plain.writes) {
    if (!op->accepted || op->accept_cycle > drain.t0) continue;
    if (env.scoreboard.host_write_b_cycle(2, op->record) == 0 ||
        env.scoreboard.host_write_b_cycle(2, op->record) >= drain.ack)
      return "plain write of host 2 accepted" + at(op->accept_cycle) + " has no memory B before the acknowledge";
  }
  if (!(result = check_in_snapshot(env, 3, steady.writes, drain.t0)).empty()) return result;

  if (!(result = release(env)).empty()) return result;
  env.run(1000);
  cut.enabled = plain.enabled = steady.enabled = false;
  env.on_cycle = nullptr;
  return finish(env);
}

// log B with SLVERR, then a clean log
std::string test_drain_log_slverr(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;
  bool failing = true;
  env.fabric->log.fail_b = [&](const MemWrite&) { return failing; };

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  Drain drain = observed(env, setup);
  if (drain.ok) return "drain_ok high after a log B with SLVERR";
  if (!drain.acked) return "no acknowledge";
  if (!(result = check_timing(env, drain, setup, true)).empty()) return result;
  LogExpect expect;
  expect.id = setup.log_id;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (env.snapshot_drain_log(setup.log_addr)[0] == GDV_DRAIN_LOG_SIGNATURE)
    return "log with SLVERR in the protected image";
  result = check_done_registers(env, drain, 1, GDV_DRAIN_STATUS_DONE | GDV_DRAIN_STATUS_LOG_ERR,
                                GDV_DRAIN_LOG_FLAG_CAUSE_START, true);
  if (!result.empty()) return result;
  if (!(result = release(env)).empty()) return result;

  failing = false;
  env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (!drain.ok) return "drain_ok low after a clean drain with an OKAY log";
  expect.count = 2;
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (env.snapshot_drain_log(setup.log_addr) != drain.log) return "OKAY log missing from the protected image";
  if (!(result = check_done_registers(env, drain, 2, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_START, true))
           .empty())
    return result;
  if (!(result = release(env)).empty()) return result;
  return finish(env);
}

// log B held past LOG_LIMIT and taken late, then a log AW held past LOG_LIMIT that a later drain waits for
std::string test_drain_log_timeout(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.log_limit = 400;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;
  bool hold = true;
  env.fabric->log.hold_b = [&](const MemWrite&) { return hold; };

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  Drain drain = observed(env, setup);
  if (drain.ok) return "drain_ok high with no log B";
  if (!(result = check_timing(env, drain, setup, true)).empty()) return result;
  const uint32_t timed_out = GDV_DRAIN_STATUS_DONE | GDV_DRAIN_STATUS_LOG_TIMEOUT;
  if (!(result = check_done_registers(env, drain, 1, timed_out, GDV_DRAIN_LOG_FLAG_CAUSE_START, true)).empty())
    return result;

  // the late B is taken and changes nothing
  hold = false;
  if (!env.run_until([&] { return !env.drain.log_responses.empty(); }, 2000))
    return stuck(env, "late log B never taken");
  env.run(10);
  if (!(result = check_done_registers(env, drain, 1, timed_out, GDV_DRAIN_LOG_FLAG_CAUSE_START, true)).empty())
    return "after the late B: " + result;
  LogExpect expect;
  expect.id = setup.log_id;
  if (!(result = check_log(env.read_drain_log(setup.log_addr), expect)).empty()) return result;
  if (!(result = release(env)).empty()) return result;
  env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);

  // the AW of the second log is never accepted in its LOG, and stays offered
  env.fabric->log.aw_ready = 0.0;
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (drain.ok) return "drain_ok high with the log AW never accepted";
  if (!(result = check_timing(env, drain, setup, true, 2)).empty()) return "second drain: " + result;
  if (!(result = check_done_registers(env, drain, 2, timed_out, GDV_DRAIN_LOG_FLAG_CAUSE_START, true)).empty())
    return "second drain: " + result;
  if (!(result = release(env)).empty()) return result;
  env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);

  // a third drain waits for the second burst past its own LOG_LIMIT, so its burst is never offered
  const uint64_t second_offer = env.drain.log_offer;
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (drain.ok) return "drain_ok high with the third log never offered";
  if (env.drain.log_offer != second_offer)
    return "third log offered" + at(env.drain.log_offer) + " behind a refused AW";
  if (drain.done != drain.ack + 1 + kGatherCycles + setup.log_limit + 1)
    return "third drain done" + at(drain.done) + ", not at the end of LOG_LIMIT";
  if (!(result = check_done_registers(env, drain, 3, timed_out, GDV_DRAIN_LOG_FLAG_CAUSE_START, true)).empty())
    return "third drain: " + result;
  if (!(result = release(env)).empty()) return result;
  env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);

  // a fourth drain offers its burst in the cycle after the second burst's AW is taken
  env.drain_write(GDV_DRAIN_REG_LOG_LIMIT, 3000);
  setup.log_limit = 3000;
  if (!(result = start_drain(env)).empty()) return result;
  env.run(150);
  if (env.drain.log_writes.size() != 1) return "a log burst completed while the fabric refused AW";
  env.fabric->log.aw_ready = 1.0;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (env.drain.log_writes.size() != 3)
    return std::to_string(env.drain.log_writes.size()) + " log bursts, expected the first, second and fourth";
  if (!(result = check_log_burst(env.drain.log_writes[1], setup, 2)).empty()) return "second burst: " + result;
  if (!(result = check_log_burst(env.drain.log_writes[2], setup, 4)).empty()) return "fourth burst: " + result;
  if (env.drain.log_offer != env.drain.log_writes[1].last_cycle + 1)
    return "fourth log offered" + at(env.drain.log_offer) + ", the second burst's AW and W done" +
           at(env.drain.log_writes[1].last_cycle);
  if (!drain.ok) return "drain_ok low after the fourth log was written";
  expect.count = 4;
  if (!(result = check_log(drain.log, expect)).empty()) return "fourth drain: " + result;
  if (!(result = check_done_registers(env, drain, 4, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_START, true))
           .empty())
    return "fourth drain: " + result;
  env.run(1000);
  if (env.drain.log_writes.size() != 3) return "the third log was written after its drain ended";
  if (!(result = release(env)).empty()) return result;

  // log B released around the end of LOG_LIMIT, so that one arrives in the cycle the limit runs out
  env.drain_write(GDV_DRAIN_REG_LOG_LIMIT, 1000);
  setup.log_limit = 1000;
  int64_t offset = 0;
  env.fabric->log.hold_b = [&](const MemWrite&) {
    return static_cast<int64_t>(env.cycle()) < static_cast<int64_t>(env.drain.log_offer + setup.log_limit) + offset;
  };
  bool expiry_seen = false;
  uint32_t count = 4;
  for (offset = -3; offset <= 3; ++offset) {
    env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);
    ++count;
    if (!(result = start_drain(env)).empty()) return result;
    if (!env.wait_drain_done(5000)) return env.error();
    drain = observed(env, setup);
    const std::string name = "B offset " + std::to_string(offset) + ": ";
    if (!(result = check_timing(env, drain, setup, true, count)).empty()) return name + result;
    env.run(20);
    for (const MemWrite& response : env.drain.log_responses) {
      if (response.id == (count & 0xF) && response.b_cycle == env.drain.log_offer + setup.log_limit) {
        expiry_seen = true;
        if (drain.ok) return name + "drain_ok high with the log B in the cycle LOG_LIMIT ran out";
      }
    }
    if (!(result = release(env)).empty()) return name + result;
  }
  if (!expiry_seen) return "no log B arrived in the cycle LOG_LIMIT ran out, so the case was not reached";
  return finish(env);
}

// a log B held while the AWID wraps: the drain 16 later, with the same AWID, offers its burst only after that B
std::string test_drain_log_id_wrap(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.log_limit = 400;
  std::string result = bring_up(env, setup, 0);
  if (!result.empty()) return result;
  bool hold = true;
  env.fabric->log.hold_b = [&](const MemWrite& write) { return hold && write.serial == 0; };

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  if (env.power_controller.ok_at_done) return "drain_ok high with the log B held";
  if (!(result = release(env)).empty()) return result;
  env.drain_write(GDV_DRAIN_REG_LOG_LIMIT, 2000);
  setup.log_limit = 2000;

  for (uint32_t count = 2; count <= 17; ++count) {
    const std::string name = "drain " + std::to_string(count) + ": ";
    env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);
    if (!(result = start_drain(env)).empty()) return name + result;
    if (count == 17) {
      env.run(200);
      if (env.drain.log_writes.size() != 16) return name + "burst offered while the B of drain 1 with its AWID is owed";
      hold = false;
    }
    if (!env.wait_drain_done(5000)) return name + env.error();
    const Drain drain = observed(env, setup);
    if (!drain.ok) return name + "drain_ok low";
    if (env.drain.log_writes.size() != count) return name + std::to_string(env.drain.log_writes.size()) + " log bursts";
    if (!(result = check_log_burst(env.drain.log_writes.back(), setup, count)).empty()) return name + result;
    LogExpect expect;
    expect.id = setup.log_id;
    expect.count = count;
    if (!(result = check_log(drain.log, expect)).empty()) return name + result;
    if (!(result = check_done_registers(env, drain, count, GDV_DRAIN_STATUS_DONE, GDV_DRAIN_LOG_FLAG_CAUSE_START, true))
             .empty())
      return name + result;
    if (count == 17) {
      const MemWrite& owed = env.drain.log_responses[count - 2];
      if (owed.serial != 0) return name + "the B of drain 1 was not the first B after the hold";
      if (env.drain.log_offer != owed.b_cycle + 1)
        return name + "burst offered" + at(env.drain.log_offer) + ", the B of drain 1 taken" + at(owed.b_cycle);
      if (drain.done != env.drain.log_responses.back().b_cycle + 1) return name + "LOG did not end with its own B";
    }
    if (!(result = release(env)).empty()) return name + result;
  }
  return finish(env);
}

// random host traffic and flushes around a drain, then service resumes with every bridge check on
std::string test_drain_release_traffic(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  std::string result = bring_up(env, setup, 6, 0);
  if (!result.empty()) return result;

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 0; host < kHosts; ++host) {
    traffic.push_back(std::make_unique<RandomTraffic>(env, host, 6, 600));
    traffic.back()->flush_percent = 6;
    traffic.back()->sync_percent = 2;
  }
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };
  env.run(2500);
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(20000)) return env.error();
  Drain drain = observed(env, setup);
  if (!drain.acked || !drain.ok) return "drain under random traffic not clean";
  LogExpect expect;
  expect.id = setup.log_id;
  expect.seq.fill(-1);
  if (!(result = check_log(drain.log, expect)).empty()) return result;
  if (!(result = release(env)).empty()) return result;

  if (!env.run_until(
          [&] {
            return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
          },
          200000))
    return stuck(env, "traffic after the release did not finish");
  env.on_cycle = nullptr;
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.reg_write(host, reg::kFlushReq, (uint32_t(group) << 16) | 0xEE);
  }
  if (!env.run_until([&] { return env.idle() && env.scoreboard.settled(); }, 50000))
    return stuck(env, "last flushes not finished");

  // a last drain on the idle bridge logs every GRP_SEQ as the hosts read it
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  drain = observed(env, setup);
  if (!(result = release(env)).empty()) return result;
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group)
      expect.seq[host * 4 + group] = env.reg_read_wait(host, GDV_HREG_GRP_SEQ(group));
  }
  expect.count = 2;
  if (!(result = check_log(drain.log, expect)).empty()) return "last drain: " + result;
  return finish(env);
}

// global reset in the middle of a drain, and accesses in the first cycle after it
std::string test_drain_reset(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.power_fail = false;
  setup.log_id = 0x0B007A00u;
  std::string result = bring_up(env, setup, 1, 0);
  if (!result.empty()) return result;

  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  if (!(result = release(env)).empty()) return result;
  const DrainLog first = env.read_drain_log(setup.log_addr);

  // second drain held in QUIESCE by a held B, then reset
  env.fabric->hold_b = [](const MemWrite&) { return true; };
  OpPtr write = env.host_write(1, 1, window_base(1, 0) + 0x300, random_bytes(env.random, 256));
  if (!env.wait_op(write)) return env.error();
  if (!(result = start_drain(env)).empty()) return result;
  env.run(100 + env.random.below(100));
  if (!env.quiesce_request() || env.power_controller.done) return "second drain not in its quiesce";
  if (env.drain.log_writes.size() != 1) return "a log burst was written before the reset";
  env.assert_reset();
  env.fabric->hold_b = nullptr;
  env.run(5 + env.random.below(10));
  if (!env.error().empty()) return env.error();
  env.release_reset();

  // accesses in the first cycle after reset on every port that takes them
  OpPtr host_access = env.reg_read(0, reg::kHostInfo, 0x11);
  OpPtr spad_write = env.reg_write(2, GDV_HREG_SPAD(3), 0x5A5A0003u, 0x12);
  ApbOpPtr bridge_apb = env.apb(reg::kApbHostBase + reg::kApbWinEn, false, 0);
  ApbOpPtr drain_apb = env.drain_apb_op(GDV_DRAIN_REG_COUNT, false, 0);
  if (!env.wait_op(host_access, 2000) || !env.wait_op(spad_write, 2000)) return env.error();
  if (!env.run_until([&] { return bridge_apb->done && drain_apb->done; }, 200))
    return "APB reads after reset never completed";
  if (drain_apb->slverr || drain_apb->rdata != 0) return "DRAIN_COUNT reads " + hex(drain_apb->rdata) + " after reset";
  if (bridge_apb->rdata != 0) return "WIN_EN of host 0 not zero after reset";
  if (env.quiesce_request()) return "quiesce request high after reset";
  const uint32_t state = env.drain_read(GDV_DRAIN_REG_STATE);
  if (state != 0) return "DRAIN_STATE reads " + hex(state) + " after reset";
  if (env.drain_read(GDV_DRAIN_REG_LOG_ID) != 0) return "DRAIN_LOG_ID not back to 0 after reset";
  if (!env.drain.log_writes.empty()) return "log written after the reset";
  if (first[GDV_DRAIN_LOG_WORD_COUNT] != 1) return "first log lost its count";

  // back to service, and the count restarts
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  setup.log_id = 0x0B007A01u;
  env.drain_configure(setup);
  if (!(result = start_drain(env)).empty()) return result;
  if (!env.wait_drain_done(5000)) return env.error();
  const Drain drain = observed(env, setup);
  LogExpect expect;
  expect.id = setup.log_id;
  if (!(result = check_log(drain.log, expect)).empty()) return "drain after reset: " + result;
  if (!(result = check_log_burst(env.drain.log_writes.back(), setup, 1)).empty()) return result;
  if (!(result = release(env)).empty()) return result;
  return finish(env);
}

// random traffic, errors and warning pulses at random cycles, each drain checked as it ends
std::string test_drain_random(TestRun& run, Env& env) {
  DrainSetup setup;
  setup.filter = 12;
  std::string result = bring_up(env, setup, 6, 0);
  if (!result.empty()) return result;
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group)
      env.reg_write(host, GDV_HREG_GRP_COALESCE(group),
                    static_cast<uint32_t>(env.random.chance(0.5) ? 0 : env.random.below(300)));
    env.host[host]->b_ready = 0.8;
    env.host[host]->r_ready = 0.8;
    env.host[host]->w_gap = 0.1;
    env.host_memory[host]->aw_ready = 0.7;
  }
  env.fabric->aw_ready = 0.8;
  env.fabric->w_ready = 0.8;
  env.fabric->b_error = 0.005;
  env.fabric->log.aw_ready = 0.7;
  env.fabric->log.b_error = 0.1;
  env.scoreboard.persistent_errors_expected = true;

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 0; host < kHosts; ++host) {
    traffic.push_back(std::make_unique<RandomTraffic>(env, host, 6, 700));
    traffic.back()->flush_percent = 5;
    traffic.back()->clear_percent = 1;
  }
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };

  uint32_t drains = 0;
  uint32_t clean = 0;
  uint32_t glitches = 0;
  const auto traffic_done = [&] {
    return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
  };
  while (!traffic_done()) {
    env.run(300 + env.random.below(1500));
    if (!env.error().empty()) return env.error();

    // a new limit and log enable in IDLE, then a warning pulse or a START
    setup.drain_limit = env.random.chance(0.3) ? static_cast<uint32_t>(env.random.range(10, 400)) : 4000;
    setup.log = env.random.chance(0.8);
    env.drain_write(GDV_DRAIN_REG_LIMIT, setup.drain_limit);
    env.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_PF_EN | (setup.log ? GDV_DRAIN_CTRL_LOG_EN : 0u));
    const bool start = env.random.chance(0.2);
    if (start) {
      if (!(result = start_drain(env)).empty()) return result;
    } else {
      const uint64_t length = env.random.below(3 * setup.filter);
      env.power_pulse(length);
      if (length < setup.filter) {
        ++glitches;
        continue;
      }
    }
    if (!env.wait_drain_done(setup.drain_limit + 5000)) return env.error();
    ++drains;
    const Drain drain = observed(env, setup);
    const std::string name = "drain " + std::to_string(drains) + ": ";

    // the log of this drain, if its B came back in time
    const MemWrite* log_b = nullptr;
    for (const MemWrite& response : env.drain.log_responses) {
      if (response.b_cycle + 1 == drain.done && response.id == (drains & 0xF)) log_b = &response;
    }
    if (setup.log && !log_b) return name + "drain_done did not follow a log B";
    const bool log_okay = !setup.log || log_b->resp == Resp::okay;
    const uint32_t status = env.drain_read(GDV_DRAIN_REG_STATUS) & 0xF;
    const uint32_t expected_status = GDV_DRAIN_STATUS_DONE | (drain.acked ? 0 : GDV_DRAIN_STATUS_TIMEOUT) |
                                     (log_okay ? 0 : GDV_DRAIN_STATUS_LOG_ERR);
    if (status != expected_status)
      return name + "DRAIN_STATUS reads " + hex(status) + ", expected " + hex(expected_status);
    if (drain.ok && !drain.acked) return name + "drain_ok high after a timeout";
    if (setup.log) {
      const uint32_t errors = drain.log[GDV_DRAIN_LOG_WORD_ERRORS] >> 16;
      if (drain.ok != (drain.acked && errors == 0 && log_okay))
        return name + "drain_ok " + std::to_string(drain.ok) + " with acknowledge " + std::to_string(drain.acked) +
               ", error pending " + hex(errors) + " and log B OKAY " + std::to_string(log_okay);
      LogExpect expect;
      expect.id = setup.log_id;
      expect.count = drains;
      expect.causes = start ? GDV_DRAIN_LOG_FLAG_CAUSE_START : GDV_DRAIN_LOG_FLAG_CAUSE_PF;
      expect.clean = drain.acked;
      expect.quiesce_time = drain.acked ? static_cast<int64_t>(drain.ack - drain.t0) : setup.drain_limit;
      expect.errors = -1;
      expect.trackers = -1;
      expect.busy = -1;
      expect.seq.fill(-1);
      if (!(result = check_log(drain.log, expect)).empty()) return name + result;
    }
    clean += drain.acked;
    if (!(result = power_back_and_release(env)).empty()) return name + result;
    env.drain_write(GDV_DRAIN_REG_STATUS, 0x3F);
  }
  env.on_cycle = nullptr;
  run.figures.push_back(std::to_string(drains) + " drains (" + std::to_string(clean) + " clean), " +
                        std::to_string(glitches) + " pulses shorter than the filter");
  if (drains == 0) return "no drain happened";
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.reg_write(host, reg::kFlushReq, (uint32_t(group) << 16) | 0xEE);
  }
  return finish(env);
}

// A check of the harness, the scoreboard or the model that failed first is reported ahead of what the test saw
// next, because the helpers stop running once one has failed.
template <std::string (*Body)(TestRun&, Env&)>
std::string with_env(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  const std::string result = Body(run, env);
  if (!result.empty() && !env.error().empty()) return env.error();
  return result;
}

}  // namespace

const std::vector<TestEntry>& drain_tests() {
  static const std::vector<TestEntry> tests = {
      {"drain_idle", with_env<test_drain_idle>},
      {"drain_log_disabled", with_env<test_drain_log_disabled>},
      {"drain_log_ids", with_env<test_drain_log_ids>},
      {"drain_glitch", with_env<test_drain_glitch>},
      {"drain_pf_disabled", with_env<test_drain_pf_disabled>},
      {"drain_registers", with_env<test_drain_registers>},
      {"drain_trigger_collisions", with_env<test_drain_trigger_collisions>},
      {"drain_load", with_env<test_drain_load>},
      {"drain_flush_pending", with_env<test_drain_flush_pending>},
      {"drain_handshake_edge", with_env<test_drain_handshake_edge>},
      {"drain_timeout", with_env<test_drain_timeout>},
      {"drain_rready_held", with_env<test_drain_rready_held>},
      {"drain_error_after_clear", with_env<test_drain_error_after_clear>},
      {"drain_error_open_epoch", with_env<test_drain_error_open_epoch>},
      {"drain_release_race", with_env<test_drain_release_race>},
      {"drain_link_down", with_env<test_drain_link_down>},
      {"drain_log_slverr", with_env<test_drain_log_slverr>},
      {"drain_log_timeout", with_env<test_drain_log_timeout>},
      {"drain_log_id_wrap", with_env<test_drain_log_id_wrap>},
      {"drain_release_traffic", with_env<test_drain_release_traffic>},
      {"drain_reset", with_env<test_drain_reset>},
      {"drain_random", with_env<test_drain_random>},
  };
  return tests;
}

}  // namespace gdv
