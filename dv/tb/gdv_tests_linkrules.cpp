#include "gdv_tests.h"

#include <algorithm>
#include <string>
#include <vector>

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

constexpr uint64_t kFirmwareBase = 0x00B000000000ull;
constexpr uint32_t kOutSizeLog2 = 16;

uint64_t firmware_address(int host, uint64_t offset) { return kFirmwareBase + (uint64_t(host) << 20) + offset; }
uint64_t outbound_host_address(int host, uint64_t offset) {
  return 0x0000006600000000ull + (uint64_t(host) << 24) + offset;
}

void map_outbound_windows(Env& env) {
  for (int host = 0; host < kHosts; ++host)
    map_outbound(env, host, 0, firmware_address(host, 0), kOutSizeLog2, outbound_host_address(host, 0));
}

std::vector<std::pair<uint64_t, uint8_t>> landed_bytes(uint64_t addr, const std::vector<uint8_t>& payload) {
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  for (size_t index = 0; index < payload.size(); ++index) bytes.emplace_back(addr + index, payload[index]);
  return bytes;
}

bool all_done(const std::vector<OpPtr>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const OpPtr& op) { return op->done; });
}

bool all_slverr(const OpPtr& op) {
  if (op->write) return op->bresp == Resp::slverr;
  if (op->rresp.size() != size_t(op->len) + 1) return false;
  for (Resp resp : op->rresp) {
    if (resp != Resp::slverr) return false;
  }
  return std::all_of(op->rdata.begin(), op->rdata.end(), [](uint8_t byte) { return byte == 0; });
}

bool all_okay(const OpPtr& op) {
  if (op->write) return op->bresp == Resp::okay;
  if (op->rresp.size() != size_t(op->len) + 1) return false;
  return std::all_of(op->rresp.begin(), op->rresp.end(), [](Resp resp) { return resp == Resp::okay; });
}

std::string op_name(const OpPtr& op) {
  char text[64];
  std::snprintf(text, sizeof text, "firmware %s id 0x%x", op->write ? "write" : "read", op->id);
  return text;
}

std::string out_miss_clear(Env& env) {
  const uint32_t miss = env.apb_read(static_cast<uint16_t>(GDV_AREG_OUT_MISS));
  if (!env.error().empty()) return env.error();
  if (miss != 0) return "OUT_MISS set by firmware accesses dropped at a link-down";
  return {};
}

// firmware accesses queued behind an AW and an AR that host 1's slave holds across a link-down
std::string test_fw_link_queued(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_outbound_windows(env);
  if (!env.error().empty()) return env.error();
  const int host = 1;
  HostMemory& slave = *env.host_memory[host];

  int failures = 0;
  std::string first_failure;
  for (int round = 0; round < 4; ++round) {
    const bool release_after_rise = round % 2 == 0;
    slave.aw_ready = 0.0;
    slave.ar_ready = 0.0;

    // three writes and three reads, the last of each with the ID of the first
    std::vector<OpPtr> writes;
    std::vector<OpPtr> reads;
    const uint64_t page = uint64_t(round) << 12;
    const std::vector<uint32_t> ids = {0x10, 0x11, 0x10};
    for (size_t index = 0; index < ids.size(); ++index) {
      const uint64_t offset = page + 0x100 * index;
      const std::vector<uint8_t> payload = random_bytes(env.random, 64);
      if (index == 0)
        env.scoreboard.expect_outbound(host, ids[index], landed_bytes(outbound_host_address(host, offset), payload));
      writes.push_back(make_write(ids[index], firmware_address(host, offset), payload, 0));
      env.firmware->submit(writes.back());
      reads.push_back(make_read(ids[index] + 0x10, firmware_address(host, page + 0x800 + 0x100 * index), 64, 0));
      env.firmware->submit(reads.back());
    }

    // the first AW and AR are presented and held, the fall comes 20 cycles later
    if (!env.run_until([&] { return writes.back()->accepted && reads.back()->accepted; }, 500))
      return stuck(env, "firmware accesses to host 1 not accepted");
    env.run(20);
    env.set_link(host, false);
    if (!release_after_rise) {
      env.run(30);
      slave.aw_ready = 1.0;
      slave.ar_ready = 1.0;
      env.run(35);
    } else {
      env.run(65);
    }
    env.set_link(host, true);
    env.run(release_after_rise ? 3 : 0);
    slave.aw_ready = 1.0;
    slave.ar_ready = 1.0;

    std::vector<OpPtr> every = writes;
    every.insert(every.end(), reads.begin(), reads.end());
    if (!env.run_until([&] { return all_done(every); }, 5000)) return stuck(env, "firmware accesses not answered");
    env.run(50);

    const std::string variant = release_after_rise ? "slave released after the rise" : "slave released while down";
    for (size_t index = 0; index < every.size(); ++index) {
      const OpPtr& op = every[index];
      const bool presented = index == 0 || index == ids.size();
      const bool right = presented ? all_okay(op) : all_slverr(op);
      if (right) continue;
      ++failures;
      if (first_failure.empty())
        first_failure = "round " + std::to_string(round) + " (" + variant + "): " + op_name(op) +
                        (presented ? " was presented before the fall but not completed normally"
                                   : " queued at the fall was not answered with SLVERR");
    }
    if (!env.error().empty()) break;
  }
  if (failures) return first_failure + " (" + std::to_string(failures) + " accesses wrong in 4 rounds)";
  const std::string miss = out_miss_clear(env);
  if (!miss.empty()) return miss;
  return finish(env);
}

// firmware accesses to host 1 waiting in the window lookup for a free ID across a link-down
std::string test_fw_link_lookup(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_outbound_windows(env);
  if (!env.error().empty()) return env.error();
  const std::vector<int> others = {0, 2, 3};
  for (int other : others) {
    env.host_memory[other]->b_delay_min = env.host_memory[other]->b_delay_max = 400;
    env.host_memory[other]->r_delay_min = env.host_memory[other]->r_delay_max = 400;
  }

  int failures = 0;
  int cases = 0;
  std::string first_failure;
  for (int round = 0; round < 8; ++round) {
    const bool write = round % 2 == 0;
    const uint64_t page = uint64_t(round) << 12;
    auto access = [&](uint32_t id, int host, uint64_t offset) {
      const uint64_t addr = firmware_address(host, page + offset);
      OpPtr op;
      if (write) {
        const std::vector<uint8_t> payload = random_bytes(env.random, 32);
        if (host != 1)
          env.scoreboard.expect_outbound(host, id, landed_bytes(outbound_host_address(host, page + offset), payload));
        op = make_write(id, addr, payload, 0);
      } else {
        op = make_read(id, addr, 32, 0);
      }
      env.firmware->submit(op);
      return op;
    };

    // eight IDs held open on hosts 0, 2 and 3, then three new IDs to host 1
    std::vector<OpPtr> held;
    for (uint32_t id = 0; id < 8; ++id) held.push_back(access(0x20 + id, others[id % 3], 0x40 * id));
    std::vector<OpPtr> waiting;
    for (uint32_t id = 0; id < 3; ++id) waiting.push_back(access(0x30 + id, 1, 0x40 * id));
    if (!env.run_until([&] { return waiting.back()->accepted; }, 500))
      return stuck(env, "firmware accesses to host 1 not accepted");
    env.run(10 + round % 3);
    env.set_link(1, false);
    env.run(60);
    env.set_link(1, true);

    std::vector<OpPtr> every = held;
    every.insert(every.end(), waiting.begin(), waiting.end());
    if (!env.run_until([&] { return all_done(every); }, 5000)) return stuck(env, "firmware accesses not answered");
    for (const OpPtr& op : held) {
      if (!all_okay(op) && first_failure.empty()) first_failure = op_name(op) + " to another host did not complete";
    }
    for (const OpPtr& op : waiting) {
      ++cases;
      if (all_slverr(op)) continue;
      ++failures;
      if (first_failure.empty())
        first_failure = "round " + std::to_string(round) + ": " + op_name(op) +
                        " waiting in the lookup at the fall of host 1 was not answered with SLVERR";
    }
    if (!env.error().empty()) break;
  }
  if (!first_failure.empty())
    return first_failure + " (" + std::to_string(failures) + " of " + std::to_string(cases) + " waiting accesses)";
  const std::string miss = out_miss_clear(env);
  if (!miss.empty()) return miss;
  return finish(env);
}

// GRP_ERR clear stuck behind a full queue

enum class Blocker { registers, flushes, held_reads };

// host 0, group 1, the sequence numbers the group has handed out, and the memory writes that fail or whose B is
// held
struct ClearRig {
  uint32_t group_err() const { return reg::kGroupBase + reg::kGroupStride * kGroup + reg::kGroupErr; }
  uint32_t flush_req(uint32_t tag) const { return (uint32_t(kGroup) << 16) | (tag & 0xFFFF); }

  // maps the windows, sets up the group and hooks the fabric's B to failing and held
  std::string start(Env& env, int windows) {
    map_windows(env, kHost, windows);
    env.setup_group(kHost, kGroup, 0);
    if (!env.error().empty()) return env.error();
    env.scoreboard.persistent_errors_expected = true;
    env.fabric->fail_b = [this](const MemWrite& write) { return write.addr == failing; };
    env.fabric->hold_b = [this](const MemWrite& write) {
      return std::find(held.begin(), held.end(), write.addr) != held.end();
    };
    return {};
  }

  std::string wait_record(Env& env, uint32_t flush) const {
    if (!env.run_until([&] { return env.scoreboard.record_status(kHost, kGroup, flush) != 0; }, 2000))
      return env.error().empty() ? "no record for flush " + std::to_string(flush) : env.error();
    return {};
  }

  static constexpr int kHost = 0;
  static constexpr int kGroup = 1;
  uint32_t issued = 0;
  uint64_t failing = ~uint64_t{0};
  std::vector<uint64_t> held;
};

std::string clear_behind(TestRun& run, Blocker blocker, int rounds) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  ClearRig rig;
  const int host = ClearRig::kHost;
  const int group = ClearRig::kGroup;
  std::string result = rig.start(env, 2);
  if (!result.empty()) return result;

  int wrong = 0;
  std::string first_wrong;
  for (int round = 0; round < rounds; ++round) {
    // W1 of the group fails on memory B, which is held until well after the clear's W beat
    const uint64_t offset = uint64_t(round) << 12;
    rig.failing = window_xlat(host, group) + offset;
    rig.held = {rig.failing};
    std::vector<OpPtr> ops;
    ops.push_back(env.host_write(host, 1, window_base(host, group) + offset, random_bytes(env.random, 256)));
    ops.push_back(env.reg_write(host, reg::kFlushReq, rig.flush_req(++rig.issued)));
    const uint32_t covering = rig.issued;

    switch (blocker) {
      case Blocker::registers:
        ops.push_back(env.reg_write(host, GDV_HREG_DB_SET(1), 0x01));
        for (int index = 0; index < 4; ++index) ops.push_back(env.reg_read(host, GDV_HREG_SPAD(index), 0x41));
        break;
      case Blocker::flushes:
        for (int index = 0; index < 4; ++index)
          ops.push_back(env.reg_write(host, reg::kFlushReq, rig.flush_req(++rig.issued)));
        break;
      case Blocker::held_reads:
        for (int index = 0; index < 5; ++index)
          ops.push_back(env.host_read(host, 2, window_base(host, group) + offset + 64 * (index % 4), 64));
        break;
    }
    OpPtr clear = env.reg_write(host, rig.group_err(), 1);
    ops.push_back(clear);

    if (!env.run_until([&] { return clear->beats_sent == 1; }, 2000))
      return stuck(env, "GRP_ERR clear W beat not taken");
    env.run(150 + env.random.below(60));
    rig.held.clear();
    if (!env.run_until([&] { return all_done(ops) && env.idle(); }, 5000))
      return stuck(env, "traffic ahead of the FLUSH_SYNC did not drain");

    OpPtr sync = env.reg_read(host, reg::kFlushSync + 4 * group, 0x42);
    const uint32_t sequence = ++rig.issued;
    if (!env.wait_op(sync)) return env.error();
    result = rig.wait_record(env, sequence - 1);
    if (!result.empty()) return result;
    for (uint32_t flush = covering; flush < sequence; ++flush) {
      if (env.scoreboard.record_status(host, group, flush) != 2 && env.error().empty())
        return "round " + std::to_string(round) + ": flush " + std::to_string(flush) + " before the clear reports " +
               std::to_string(env.scoreboard.record_status(host, group, flush)) + ", expected 2";
    }
    const uint32_t expected = (2u << 16) | sequence;
    const uint32_t value = Env::read_word(sync);
    if (value != expected) {
      ++wrong;
      if (first_wrong.empty())
        first_wrong = "round " + std::to_string(round) + ": FLUSH_SYNC " + std::to_string(sequence) + " returned " +
                      std::to_string(value >> 16) + " for status and " + std::to_string(value & 0xFFFF) +
                      " for sequence, expected status 2, as W1 failed after the clear's W beat";
    }

    // a clear with the group idle starts the next round clean
    OpPtr again = env.reg_write(host, rig.group_err(), 1);
    if (!env.wait_op(again)) return env.error();
    env.run(20);
    if (env.reg_read_wait(host, rig.group_err()) != 0 && env.error().empty())
      return "round " + std::to_string(round) + ": GRP_ERR still set after a clear with the group idle";
  }
  if (wrong) return first_wrong + " (" + std::to_string(wrong) + " of " + std::to_string(rounds) + " rounds)";
  return finish(env);
}

std::string test_clear_behind_reg_queue(TestRun& run) { return clear_behind(run, Blocker::registers, 8); }
std::string test_clear_behind_fifth_flush(TestRun& run) { return clear_behind(run, Blocker::flushes, 4); }
std::string test_clear_behind_held_reads(TestRun& run) { return clear_behind(run, Blocker::held_reads, 4); }

// errors whose memory B comes before the clear's W beat are cleared, also with the clear waiting behind a full
// register queue, and a second clear of the same sequence clears an error that came between the two
std::string test_clear_error_before_w(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  ClearRig rig;
  const int host = ClearRig::kHost;
  const int group = ClearRig::kGroup;
  std::string result = rig.start(env, 5);
  if (!result.empty()) return result;
  auto sync_status = [&](const std::string& what) -> std::string {
    OpPtr sync = env.reg_read(host, reg::kFlushSync + 4 * group, 0x42);
    const uint32_t sequence = ++rig.issued;
    if (!env.wait_op(sync)) return env.error();
    const uint32_t value = Env::read_word(sync);
    if (value != ((1u << 16) | sequence))
      return what + ": FLUSH_SYNC " + std::to_string(sequence) + " returned status " + std::to_string(value >> 16) +
             " and sequence " + std::to_string(value & 0xFFFF) + ", expected status 1";
    return {};
  };

  for (int round = 0; round < 4; ++round) {
    // W1 fails and its memory B arrives, then a clear waits behind a register queue held by a plain write
    const uint64_t offset = uint64_t(round) << 13;
    rig.failing = window_xlat(host, group) + offset;
    const uint64_t plain = window_xlat(host, 4) + offset;
    rig.held = {plain};
    OpPtr lost = env.host_write(host, 1, window_base(host, group) + offset, random_bytes(env.random, 256));
    env.reg_write(host, reg::kFlushReq, rig.flush_req(++rig.issued));
    if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(host, lost->record) != 0; }, 3000))
      return stuck(env, "round " + std::to_string(round) + ": W1 got no memory B before the clear");
    std::vector<OpPtr> ops;
    ops.push_back(env.host_write(host, 1, window_base(host, 4) + offset, random_bytes(env.random, 256)));
    ops.push_back(env.reg_write(host, GDV_HREG_DB_SET(1), 0x01));
    for (int index = 0; index < 4; ++index) ops.push_back(env.reg_read(host, GDV_HREG_SPAD(index), 0x41));
    OpPtr clear = env.reg_write(host, rig.group_err(), 1);
    ops.push_back(clear);
    if (!env.run_until([&] { return clear->beats_sent == 1; }, 2000))
      return stuck(env, "GRP_ERR clear W beat not taken");
    env.run(100 + env.random.below(100));
    rig.held.clear();
    if (!env.run_until([&] { return all_done(ops) && env.idle(); }, 5000))
      return stuck(env, "traffic ahead of the FLUSH_SYNC did not drain");
    result = sync_status("round " + std::to_string(round) + ", error before a queued clear");
    if (!result.empty()) return result;

    // W1 fails between two clears of sequence n + 1 while W0, behind it in the same epoch, holds flush n
    const uint64_t second = offset + 0x1000;
    const uint64_t keeper = window_xlat(host, group) + second + 0x800;
    rig.failing = window_xlat(host, group) + second;
    rig.held = {keeper, rig.failing};
    std::vector<OpPtr> pair;
    pair.push_back(env.host_write(host, 1, window_base(host, group) + second, random_bytes(env.random, 128)));
    pair.push_back(env.host_write(host, 1, window_base(host, group) + second + 0x800, random_bytes(env.random, 128)));
    pair.push_back(env.reg_write(host, reg::kFlushReq, rig.flush_req(++rig.issued)));
    const uint32_t held_flush = rig.issued;
    OpPtr first_clear = env.reg_write(host, rig.group_err(), 1);
    pair.push_back(first_clear);
    if (!env.run_until([&] { return first_clear->done; }, 2000)) return stuck(env, "first clear not answered");
    env.run(20);
    rig.held = {keeper};
    if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(host, pair[0]->record) != 0; }, 3000))
      return stuck(env, "round " + std::to_string(round) + ": W1 got no memory B between the clears");
    env.run(20);
    pair.push_back(env.reg_write(host, rig.group_err(), 1));
    if (!env.run_until([&] { return pair.back()->done; }, 2000)) return stuck(env, "second clear not answered");
    env.run(20);
    rig.held.clear();
    if (!env.run_until([&] { return all_done(pair) && env.idle(); }, 5000))
      return stuck(env, "flush held by W0 did not complete");
    result = rig.wait_record(env, held_flush);
    if (!result.empty()) return result;
    if (env.scoreboard.record_status(host, group, held_flush) != 2 && env.error().empty())
      return "round " + std::to_string(round) + ": flush " + std::to_string(held_flush) +
             " with a failed write reports " + std::to_string(env.scoreboard.record_status(host, group, held_flush));
    result = sync_status("round " + std::to_string(round) + ", error between two clears of one sequence");
    if (!result.empty()) return result;
  }
  return finish(env);
}

}  // namespace

const std::vector<TestEntry>& link_rule_tests() {
  static const std::vector<TestEntry> tests = {
      {"fw_link_queued", test_fw_link_queued},
      {"fw_link_lookup", test_fw_link_lookup},
      {"clear_behind_reg_queue", test_clear_behind_reg_queue},
      {"clear_behind_fifth_flush", test_clear_behind_fifth_flush},
      {"clear_behind_held_reads", test_clear_behind_held_reads},
      {"clear_error_before_w", test_clear_error_before_w},
  };
  return tests;
}

}  // namespace gdv
