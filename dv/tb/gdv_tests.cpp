#include "gdv_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

// directed tests

std::string test_smoke(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 1);
  if (!env.error().empty()) return env.error();

  const uint16_t window = reg::kApbHostBase;
  const uint32_t attr = env.apb_read(window + reg::kApbWinAttr);
  if (attr != 0x207) return "window 0 ATTR reads " + std::to_string(attr) + " after writing 0x207";
  if ((env.apb_read(window + reg::kApbWinEn) & 1) != 1) return "WIN_EN bit 0 not set";

  if (env.reg_read_wait(0, reg::kId) != reg::kBlockId && env.error().empty()) return "ID register mismatch";

  const std::vector<uint8_t> payload = random_bytes(env.random, 64);
  OpPtr write = env.host_write(0, 3, window_base(0, 0) + 0x1040, payload);
  if (!env.wait_op(write)) return env.error();
  OpPtr read = env.host_read(0, 4, window_base(0, 0) + 0x1040, 64);
  if (!env.wait_op(read)) return env.error();
  if (read->rdata.size() < payload.size()) return "read back returned " + std::to_string(read->rdata.size()) + " bytes";
  for (size_t byte = 0; byte < payload.size(); ++byte) {
    if (read->rdata[byte] != payload[byte]) return "read back differs at byte " + std::to_string(byte);
  }
  return finish(env);
}

std::string test_flush_record(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 4);
  env.setup_group(0, 1, 0);
  if (!env.error().empty()) return env.error();

  // a 4 KiB record copied through window 1 (group 1), then FLUSH_REQ
  for (int chunk = 0; chunk < 16; ++chunk) {
    env.host_write(0, chunk % 4, window_base(0, 1) + 0x2000 + chunk * 256, random_bytes(env.random, 256));
  }
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x2A);
  if (!env.run_until([&] { return env.scoreboard.messages(0, 1) == 1; }, 20000))
    return env.error().empty() ? "no record and message for the first flush" : env.error();
  if (env.scoreboard.last_record_status(0, 1) != 1) return "first flush did not report success";

  // an empty flush right behind
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x2B);
  if (!env.run_until([&] { return env.scoreboard.messages(0, 1) == 2; }, 20000))
    return env.error().empty() ? "no record and message for the empty flush" : env.error();

  const uint32_t seq = env.reg_read_wait(0, reg::kGroupBase + reg::kGroupStride + reg::kGroupSeq);
  if (seq != 0x00020002u && env.error().empty())
    return "GRP_SEQ reads " + std::to_string(seq) + ", expected assigned 2 and completed 2";
  if (env.scoreboard.records(0, 1) != 2) return "expected two records";
  return finish(env);
}

std::string test_flush_sync(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 1, 4);
  env.setup_group(1, 2, 0);
  if (!env.error().empty()) return env.error();

  for (int chunk = 0; chunk < 8; ++chunk) {
    env.host_write(1, 5, window_base(1, 2) + chunk * 256 + 0x40, random_bytes(env.random, 200));
  }
  OpPtr sync = env.reg_read(1, reg::kFlushSync + 4 * 2, 9);
  if (!env.wait_op(sync)) return env.error();
  const uint32_t first = Env::read_word(sync);
  if (first != 0x00010001u && env.error().empty()) return "first FLUSH_SYNC returned " + std::to_string(first);

  // FLUSH_REQ and FLUSH_SYNC share the sequence
  env.host_write(1, 5, window_base(1, 2) + 0x8000, random_bytes(env.random, 256));
  env.reg_write(1, reg::kFlushReq, (2u << 16) | 0x77);
  env.host_write(1, 6, window_base(1, 2) + 0x9000, random_bytes(env.random, 96));
  OpPtr second = env.reg_read(1, reg::kFlushSync + 4 * 2, 9);
  if (!env.wait_op(second)) return env.error();
  if (Env::read_word(second) != 0x00010003u && env.error().empty())
    return "second FLUSH_SYNC returned " + std::to_string(Env::read_word(second)) + ", expected sequence 3";
  if (env.scoreboard.records(1, 2) != 1 && env.error().empty()) return "FLUSH_REQ between the syncs left no record";

  // a sync on a group with nothing written completes at once
  OpPtr empty = env.reg_read(1, reg::kFlushSync + 4 * 3, 10);
  if (!env.wait_op(empty, 200)) return env.error();
  if (Env::read_word(empty) != 0x00010001u && env.error().empty()) return "empty FLUSH_SYNC did not return sequence 1";
  return finish(env);
}

std::string test_faults(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  map_windows(env, host, 1);
  WindowSetup read_only;
  read_only.base = window_base(host, 1);
  read_only.size_log2 = kWindowSizeLog2;
  read_only.xlat = window_xlat(host, 1);
  read_only.write = false;
  env.map_window(host, 1, read_only);
  if (!env.error().empty()) return env.error();

  // one access per cause, each answered with SLVERR, in turn so that the queue order is known
  OpPtr fixed = make_read(0x23, window_base(host, 0) + 0x200, 64, 2);
  fixed->burst = 0;
  std::vector<std::function<OpPtr()>> accesses = {
      [&] { return env.host_write(host, 0x21, window_base(host, 3) + 0x40, random_bytes(env.random, 64)); },
      [&] { return env.host_write(host, 0x22, window_base(host, 1) + 0x100, random_bytes(env.random, 32)); },
      [&] {
        env.host[host]->submit(fixed);
        return fixed;
      },
      [&] { return env.host_write(host, 0x24, reg::kScratchpad + 4, {0x11, 0x22}, 0); },
      [&] { return env.reg_read(host, 0xF00, 0x25); },
      [&] { return env.host_read(host, 0x26, window_base(host, 0) + 0xFE0, 64, 2); },
  };
  std::vector<OpPtr> refused;
  for (const auto& access : accesses) {
    refused.push_back(access());
    if (!env.wait_op(refused.back())) return env.error();
  }
  if (!env.error().empty()) return env.error();

  // the queue holds exactly these records, oldest first
  std::deque<FaultRecord> expected = env.scoreboard.faults(host);
  const uint32_t count = env.reg_read_wait(host, reg::kFaultCount);
  if (count != expected.size() && env.error().empty())
    return "FAULT_COUNT reads " + std::to_string(count) + ", expected " + std::to_string(expected.size());
  while (!expected.empty()) {
    const FaultRecord record = expected.front();
    expected.pop_front();
    uint32_t words[4];
    for (int word = 0; word < 4; ++word) words[word] = env.reg_read_wait(host, reg::kFaultHead + 4 * word);
    const uint32_t info = record.id | (uint32_t(record.len) << 8) | (uint32_t(record.bar) << 16) |
                          (uint32_t(record.write) << 19) | (uint32_t(record.cause) << 20) |
                          (uint32_t(record.size) << 24) | (uint32_t(record.burst) << 28);
    if (words[0] != static_cast<uint32_t>(record.addr) || words[1] != static_cast<uint32_t>(record.addr >> 32) ||
        words[2] != info || words[3] != 0) {
      char text[160];
      std::snprintf(text, sizeof text, "fault record %08x %08x %08x %08x, expected %08x %08x %08x 00000000",
                    words[0], words[1], words[2], words[3], static_cast<uint32_t>(record.addr),
                    static_cast<uint32_t>(record.addr >> 32), info);
      return text;
    }
    env.reg_write(host, reg::kFaultPop, 1);
  }
  if (env.reg_read_wait(host, reg::kFaultCount) != 0 && env.error().empty()) return "fault queue not empty after pops";

  // no other host sees them
  for (int other = 0; other < kHosts; ++other) {
    if (other == host) continue;
    if (env.reg_read_wait(other, reg::kFaultCount) != 0 && env.error().empty())
      return "host " + std::to_string(other) + " sees fault records of host " + std::to_string(host);
  }
  const uint32_t counted = env.apb_read(reg::kApbHostBase + host * reg::kApbHostStride + 0x210);
  if (counted != refused.size() && env.error().empty())
    return "FAULT_CNT reads " + std::to_string(counted) + ", expected " + std::to_string(refused.size());
  return finish(env);
}

std::string test_doorbell(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 1);

  // host 1 reads host 0's memory through its window 1
  WindowSetup peer;
  peer.base = window_base(1, 1);
  peer.size_log2 = kWindowSizeLog2;
  peer.xlat = window_xlat(0, 0);
  peer.write = false;
  peer.persistent = false;
  env.map_window(1, 1, peer);

  // doorbell vector of host 1, bits of host 0 unmasked
  const uint32_t entry = reg::kMsixTable + 4 * reg::kMsixStride;
  env.reg_write(1, entry + 0x0, static_cast<uint32_t>(msix_address(1, 4)));
  env.reg_write(1, entry + 0x4, static_cast<uint32_t>(msix_address(1, 4) >> 32));
  env.reg_write(1, entry + 0x8, msix_data(1, 4));
  env.reg_write(1, entry + 0xC, 0);
  if (!env.wait_op(env.reg_write(1, reg::kDoorbell + 0x10, 0xFF))) return env.error();
  if (!env.error().empty()) return env.error();

  // data, then the doorbell behind it
  for (int chunk = 0; chunk < 16; ++chunk) {
    env.host_write(0, chunk % 4, window_base(0, 0) + 0x3000 + chunk * 256, random_bytes(env.random, 256));
  }
  env.reg_write(0, reg::kDoorbell + 0x20 + 4 * 1, 0x01);

  // the peer polls, then reads the data
  uint32_t doorbell = 0;
  for (int poll = 0; poll < 400 && !(doorbell & 1); ++poll) {
    doorbell = env.reg_read_wait(1, reg::kDoorbell);
    if (!env.error().empty()) return env.error();
  }
  if (doorbell != 0x01) return "DB of host 1 reads " + std::to_string(doorbell) + ", expected 0x1";
  std::vector<OpPtr> reads;
  for (int chunk = 0; chunk < 16; ++chunk) {
    reads.push_back(env.host_read(1, chunk % 8, window_base(1, 1) + 0x3000 + chunk * 256, 256));
  }
  for (const OpPtr& read : reads) {
    if (!env.wait_op(read)) return env.error();
  }
  if (!env.run_until([&] { return env.scoreboard.messages(1, 4) == 1; }, 2000))
    return env.error().empty() ? "no doorbell message on host 1" : env.error();
  env.reg_write(1, reg::kDoorbell + 0x4, 0x01);
  if (env.reg_read_wait(1, reg::kDoorbell) != 0 && env.error().empty()) return "DB_CLR left the bit set";

  // scratchpads are shared with firmware
  env.reg_write(2, reg::kScratchpad + 4 * 5, 0x5C5C0005u);
  env.reg_read_wait(2, reg::kScratchpad + 4 * 5);
  const uint32_t seen = env.apb_read(reg::kApbScratchpad + 4 * 5);
  if (seen != 0x5C5C0005u && env.error().empty()) return "APB reads SPAD[5] as " + std::to_string(seen);
  env.apb_write(reg::kApbScratchpad + 4 * 6, 0xABCD0006u);
  const uint32_t peer_seen = env.reg_read_wait(3, reg::kScratchpad + 4 * 6);
  if (peer_seen != 0xABCD0006u && env.error().empty()) return "host 3 reads SPAD[6] as " + std::to_string(peer_seen);
  return finish(env);
}

std::string test_window_reprogram(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  const int window = 3;
  map_windows(env, host, 4);
  if (!env.error().empty()) return env.error();
  const uint16_t block = reg::kApbHostBase + host * reg::kApbHostStride;
  const uint16_t entry = block + window * reg::kApbWinStride;
  const uint64_t base = window_base(host, window);

  // aligned and split writes, reads held behind them and plain reads, all through the window
  std::vector<OpPtr> traffic;
  for (int chunk = 0; chunk < 16; ++chunk) {
    const uint64_t offset = chunk * 0x200 + ((chunk & 1) ? 0xC0 : 0);
    traffic.push_back(env.host_write(host, chunk % 4, base + offset, random_bytes(env.random, 256)));
    if (chunk % 3 == 0) traffic.push_back(env.host_read(host, 4 + chunk % 2, base + offset, 128));
    if (chunk % 4 == 1) traffic.push_back(env.host_read(host, 6, base + 0x8000 + chunk * 256, 256));
  }
  for (int chunk = 0; chunk < 12; ++chunk) {
    traffic.push_back(env.host_write(host, chunk % 4, base + 0x4000 + chunk * 256, random_bytes(env.random, 256)));
  }
  traffic.push_back(env.host_read(host, 7, base + 0x100, 128));
  if (!env.run_until([&] { return traffic.back()->accepted; }, 2000)) return "traffic not accepted";
  env.run(4);

  // enabled window: reprogramming is refused
  ApbOpPtr refused = env.apb(entry + reg::kApbWinXlatLo, true, 0x12345000u);
  if (!env.run_until([&] { return refused->done; }, 100)) return "APB write not answered";
  if (!refused->slverr) return "WIN_XLAT_LO write to an enabled window did not get PSLVERR";

  // disable and drain. Requests still waiting in the lookup at WIN_CLR_EN may end as misses.
  env.apb_write(block + reg::kApbWinClrEn, 1u << window);
  bool seen_busy = false;
  uint32_t busy = 1u << window;
  for (int poll = 0; poll < 2000 && (busy >> window) & 1; ++poll) {
    busy = env.apb_read(block + reg::kApbWinBusy);
    if ((busy >> window) & 1) seen_busy = true;
    if (!env.error().empty()) return env.error();
  }
  if ((busy >> window) & 1) return "WIN_BUSY never drained";
  if (!seen_busy) return "WIN_BUSY was clear with requests of the window in flight";
  const uint64_t drained = env.cycle();
  std::vector<OpPtr> unretired;
  for (const OpPtr& op : traffic) {
    if (op->write && env.scoreboard.host_write_b_cycle(host, op->record) == 0) unretired.push_back(op);
  }

  // refused while disabled
  OpPtr missed = env.host_write(host, 1, base + 0x40, random_bytes(env.random, 32));
  if (!env.wait_op(missed)) return env.error();
  for (const OpPtr& op : traffic) {
    if (!env.wait_op(op)) return env.error();
  }

  // every request that hit the window had finished when WIN_BUSY read clear
  for (const OpPtr& op : unretired) {
    if (op->bresp != Resp::slverr)
      return "WIN_BUSY read clear at cycle " + std::to_string(drained) + " before the memory B of a write it counts";
  }
  int late = 0;
  for (const OpPtr& op : traffic) {
    if (op->late_miss) ++late;
    // the host port may still hold the last beats of a finished read
    if (!op->write && !op->late_miss && op->done_cycle > drained + 64)
      return "WIN_BUSY read clear at cycle " + std::to_string(drained) + " while a read of the window returned until " +
             std::to_string(op->done_cycle);
  }
  run.figures.push_back("requests refused by a lookup that ended after WIN_CLR_EN: " + std::to_string(late) + " of " +
                        std::to_string(traffic.size()));

  // BASE, SIZE, XLAT and ATTR, then WIN_SET_EN
  WindowSetup moved;
  moved.base = base;
  moved.size_log2 = 16;
  moved.xlat = window_xlat(host, 9);
  moved.group = 1;
  env.map_window(host, window, moved);
  if (!env.error().empty()) return env.error();
  const std::vector<uint8_t> payload = random_bytes(env.random, 256);
  OpPtr split = env.host_write(host, 2, base + 0x8C0, payload);
  for (int chunk = 0; chunk < 8; ++chunk) {
    env.host_write(host, chunk % 4, base + 0x1000 + chunk * 64, random_bytes(env.random, 64));
  }
  OpPtr check = env.host_read(host, 5, base + 0x8C0, 256);
  if (!env.wait_op(check)) return env.error();
  for (size_t byte = 0; byte < payload.size(); ++byte) {
    if (check->rdata[byte] != payload[byte]) return "read through the moved window differs at byte " + std::to_string(byte);
  }
  std::string result = finish(env);
  if (!result.empty()) return result;
  for (size_t byte = 0; byte < payload.size(); ++byte) {
    if (env.fabric->memory().read(window_xlat(host, 9) + 0x8C0 + byte) != payload[byte])
      return "write after reprogramming missing at the new translation, byte " + std::to_string(byte);
  }
  return {};
}

std::string test_group_error(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 2);
  env.setup_group(0, 0, 0);
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;

  // writes at pages 0 and 2 of window 0 and page 5 of window 1 fail on memory B
  const uint64_t memory = window_xlat(0, 0);
  const uint64_t other = window_xlat(0, 1);
  env.fabric->fail_b = [memory, other](const MemWrite& write) {
    const uint64_t page = (write.addr - memory) >> 12;
    return page == 0 || page == 2 || write.addr - other == (5ull << 12);
  };

  uint32_t tag = 0;
  auto flush_after_write = [&](uint64_t page, bool clear_first) -> std::string {
    if (clear_first) env.reg_write(0, reg::kGroupBase + reg::kGroupErr, 1);
    env.host_write(0, 1, window_base(0, 0) + (page << 12), random_bytes(env.random, 256));
    const uint64_t records = env.scoreboard.records(0, 0);
    env.reg_write(0, reg::kFlushReq, ++tag);
    if (!env.run_until([&] { return env.scoreboard.records(0, 0) > records; }, 5000))
      return env.error().empty() ? "flush " + std::to_string(tag) + " left no record" : env.error();
    return {};
  };
  auto expect_status = [&](uint32_t status) -> std::string {
    if (!env.error().empty()) return env.error();
    if (env.scoreboard.last_record_status(0, 0) != status)
      return "flush " + std::to_string(tag) + " reports status " +
             std::to_string(env.scoreboard.last_record_status(0, 0)) + ", expected " + std::to_string(status);
    return {};
  };
  std::string result;

  // error, then a clear with no flush pending
  if (!(result = flush_after_write(0, false)).empty() || !(result = expect_status(2)).empty()) return result;
  if (env.reg_read_wait(0, reg::kGroupBase + reg::kGroupErr) != 1 && env.error().empty()) return "GRP_ERR not set";
  if (!(result = flush_after_write(1, true)).empty() || !(result = expect_status(1)).empty()) return result;
  if (env.reg_read_wait(0, reg::kGroupBase + reg::kGroupErr) != 0 && env.error().empty()) return "GRP_ERR not cleared";

  // a clear recorded while flush 3 waits for its failing write: flush 3 fails on its own epoch, and flush 4 fails
  // because that error arrived after the clear was recorded
  env.host_write(0, 1, window_base(0, 0) + (2ull << 12), random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, ++tag);
  env.reg_write(0, reg::kGroupBase + reg::kGroupErr, 1);
  const uint64_t records = env.scoreboard.records(0, 0);
  if (!env.run_until([&] { return env.scoreboard.records(0, 0) > records; }, 5000))
    return env.error().empty() ? "flush 3 left no record" : env.error();
  if (!(result = expect_status(2)).empty()) return result;
  if (!(result = flush_after_write(3, false)).empty() || !(result = expect_status(2)).empty()) return result;

  // group 1: an error in epoch 1 arrives after the empty epoch 2 has drained, and both flushes report it
  env.setup_group(0, 1, 0);
  const uint64_t group_records = env.scoreboard.records(0, 1);
  env.host_write(0, 2, window_base(0, 1) + (5ull << 12), random_bytes(env.random, 128));
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x51);
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x52);
  if (!env.run_until([&] { return env.scoreboard.records(0, 1) >= group_records + 2; }, 5000))
    return env.error().empty() ? "group 1 flushes left no records" : env.error();
  if (env.scoreboard.last_record_status(0, 1) != 2 && env.error().empty())
    return "the empty flush behind a failed epoch reports success";
  return finish(env);
}

std::string test_msix_pending(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 3, 4);
  env.setup_group(3, 2, 0, false);
  if (!env.error().empty()) return env.error();

  // masked: the record goes out, the message becomes pending
  env.host_write(3, 0, window_base(3, 2) + 0x500, random_bytes(env.random, 100));
  env.reg_write(3, reg::kFlushReq, (2u << 16) | 0x99);
  if (!env.run_until([&] { return env.scoreboard.records(3, 2) == 1; }, 5000))
    return env.error().empty() ? "no record" : env.error();
  env.run(100);
  if (env.scoreboard.messages(3, 2) != 0) return "message sent while masked";
  const uint32_t pending = env.reg_read_wait(3, reg::kMsixPba);
  if (pending != (1u << 2) && env.error().empty()) return "MSIX_PBA reads " + std::to_string(pending) + ", expected 0x4";

  // unmasking sends it and clears the bit
  env.reg_write(3, reg::kMsixTable + 2 * reg::kMsixStride + 0xC, 0);
  if (!env.run_until([&] { return env.scoreboard.messages(3, 2) == 1; }, 2000))
    return env.error().empty() ? "no message after unmask" : env.error();
  if (env.reg_read_wait(3, reg::kMsixPba) != 0 && env.error().empty()) return "MSIX_PBA not cleared by the message";
  return finish(env);
}

std::string test_link_down(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) env.setup_group(host, 0, 0);
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;

  // host 1 streams writes into group 0 behind a first flush, the others run random traffic
  const int victim = 1;
  for (int chunk = 0; chunk < 8; ++chunk) {
    env.host_write(victim, chunk % 4, window_base(victim, 0) + chunk * 256, random_bytes(env.random, 256));
  }
  env.reg_write(victim, reg::kFlushReq, 0x1);
  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 0; host < kHosts; ++host) {
    if (host != victim) traffic.push_back(std::make_unique<RandomTraffic>(env, host, 4, 400));
  }
  uint64_t next = 8;
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
    while (env.host[victim]->outstanding() < 6) {
      // every other write crosses a 256-byte boundary, never a page
      const uint64_t offset = (next % 16 == 15) ? 0 : 0x40 * (next & 1);
      env.host_write(victim, next % 4, window_base(victim, 0) + (next % 64) * 256 + offset,
                     random_bytes(env.random, 200));
      if (next % 5 == 0) env.host_read(victim, 6, window_base(victim, 0) + ((next + 32) % 64) * 256, 64);
      ++next;
    }
  };

  // drop the link in the middle of a burst whose AW is already accepted
  env.run(300 + env.random.below(200));
  OpPtr cut;
  if (!env.run_until([&] {
        cut = env.host[victim]->burst_in_progress();
        return cut && cut->accepted && cut->user != 0;
      }, 4000))
    return "no accepted burst in progress to cut";
  env.set_link(victim, false);
  env.run(40 + env.random.below(40));
  if (!env.error().empty()) return env.error();
  env.set_link(victim, true);
  env.run(2);

  // let the memory side drain, so that the drops have retired before the new driver starts
  env.on_cycle = nullptr;
  if (!env.run_until([&] { return env.idle(); }, 20000)) return stuck(env, "ports did not drain after the link came back");
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };

  // the register file is back to reset values, the windows are kept
  if (env.reg_read_wait(victim, reg::kGroupBase + reg::kRecordLo) != 0 && env.error().empty())
    return "GRP_RECORD_LO survived the link-down";
  if (env.reg_read_wait(victim, reg::kMsixTable + 0xC) != 1 && env.error().empty())
    return "MSI-X vector 0 not masked after the link-down";
  if ((env.apb_read(reg::kApbHostBase + victim * reg::kApbHostStride + reg::kApbWinEn) & 0xF) != 0xF &&
      env.error().empty())
    return "windows of host 1 lost their enables";

  // the new driver clears GRP_ERR: the first flush still reports error if it covers a dropped write
  env.setup_group(victim, 0, 0);
  env.reg_write(victim, reg::kGroupBase + reg::kGroupErr, 1);
  env.host_write(victim, 2, window_base(victim, 0) + 0x8000, random_bytes(env.random, 256));
  const uint64_t before = env.scoreboard.records(victim, 0);
  env.reg_write(victim, reg::kFlushReq, 0x2);
  if (!env.run_until([&] { return env.scoreboard.records(victim, 0) > before; }, 5000))
    return env.error().empty() ? "no record after the link came back" : env.error();
  run.figures.push_back("persistent writes dropped at the link-down: " +
                        std::to_string(env.scoreboard.dropped_writes(victim, 0)));
  if (!env.error().empty()) return env.error();
  if (cut->bresp != Resp::slverr) return "the write cut by the link-down did not get SLVERR";
  if (env.scoreboard.dropped_writes(victim, 0) == 0) return "the cut write was not counted as dropped";
  if (env.scoreboard.last_record_status(victim, 0) != 2)
    return "first flush after the link-down reports status " +
           std::to_string(env.scoreboard.last_record_status(victim, 0)) + " although it covers " +
           std::to_string(env.scoreboard.dropped_writes(victim, 0)) + " dropped writes";

  env.host_write(victim, 2, window_base(victim, 0) + 0x9000, random_bytes(env.random, 256));
  const uint64_t records = env.scoreboard.records(victim, 0);
  env.reg_write(victim, reg::kFlushReq, 0x3);
  if (!env.run_until([&] { return env.scoreboard.records(victim, 0) > records; }, 5000))
    return env.error().empty() ? "no record for the second flush" : env.error();
  if (env.scoreboard.last_record_status(victim, 0) != 1 && env.error().empty())
    return "second flush after the link-down reports error";
  if (!env.run_until([&] {
        return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
      }, 200000))
    return stuck(env, "traffic of the other hosts did not finish");
  env.on_cycle = nullptr;
  return finish(env);
}

std::string test_outbound(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  const int window = 1;
  const uint64_t firmware_base = 0x00A000000000ull;
  const uint64_t host_base = 0x0000007700000000ull;

  // outbound window (2, 1): 64 KiB of firmware space onto host 2 memory
  const uint16_t entry = 0x2000 + 0x20 * (8 * host + window);
  env.apb_write(entry + 0x0, static_cast<uint32_t>(firmware_base) & 0xFFFFF000u);
  env.apb_write(entry + 0x4, static_cast<uint32_t>(firmware_base >> 32) & 0xFFFF);
  env.apb_write(entry + 0x8, 16);
  env.apb_write(entry + 0xC, static_cast<uint32_t>(host_base) & 0xFFFFF000u);
  env.apb_write(entry + 0x10, static_cast<uint32_t>(host_base >> 32));
  const uint16_t control = 0x2400 + 0x10 * host;
  env.apb_write(control + 0x4, 1u << window);
  if (!env.error().empty()) return env.error();

  // a 256-byte write lands translated, with the firmware ID
  const std::vector<uint8_t> payload = random_bytes(env.random, 256);
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  for (size_t index = 0; index < payload.size(); ++index) bytes.emplace_back(host_base + 0x1200 + index, payload[index]);
  env.scoreboard.expect_outbound(host, 0x33, bytes);
  OpPtr write = make_write(0x33, firmware_base + 0x1200, payload, 0);
  env.firmware->submit(write);
  if (!env.wait_op(write, 5000)) return env.error();
  if (write->bresp != Resp::okay) return "firmware write got B " + std::to_string(static_cast<int>(write->bresp));

  // read back through the window
  OpPtr read = make_read(0x34, firmware_base + 0x1200, 256, 0);
  env.firmware->submit(read);
  if (!env.wait_op(read, 5000)) return env.error();
  for (size_t index = 0; index < payload.size(); ++index) {
    if (read->rresp[index / 32] != Resp::okay || read->rdata[index] != payload[index])
      return "firmware read back differs at byte " + std::to_string(index);
  }

  // a miss is refused and recorded
  OpPtr missed = make_write(0x35, firmware_base + 0x100000, random_bytes(env.random, 64), 0);
  env.firmware->submit(missed);
  if (!env.wait_op(missed, 5000)) return env.error();
  if (missed->bresp != Resp::slverr) return "firmware write outside every outbound window did not get SLVERR";
  if (env.apb_read(0x0020) != 1 && env.error().empty()) return "OUT_MISS not set";
  if (env.apb_read(0x0024) != static_cast<uint32_t>(firmware_base + 0x100000) && env.error().empty())
    return "OUT_MISS_ADDR_LO does not hold the refused address";

  // a host error disables the window
  env.host_memory[host]->b_error = 1.0;
  std::vector<std::pair<uint64_t, uint8_t>> failing;
  const std::vector<uint8_t> small = random_bytes(env.random, 32);
  for (size_t index = 0; index < small.size(); ++index) failing.emplace_back(host_base + 0x2000 + index, small[index]);
  env.scoreboard.expect_outbound(host, 0x36, failing);
  OpPtr faulted = make_write(0x36, firmware_base + 0x2000, small, 0);
  env.firmware->submit(faulted);
  if (!env.wait_op(faulted, 5000)) return env.error();
  env.host_memory[host]->b_error = 0.0;
  if (faulted->bresp != Resp::slverr) return "host SLVERR not returned to firmware";
  if (((env.apb_read(control + 0x0) >> window) & 1) && env.error().empty()) return "OUT_EN bit still set after a host error";
  if (!((env.apb_read(control + 0xC) >> window) & 1) && env.error().empty()) return "OUT_FAULT bit not set";
  return finish(env);
}

std::string test_hazard(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 1);
  env.setup_group(0, 0, 0);
  if (!env.error().empty()) return env.error();

  // one host alone, so every request reaches the ordering point right behind the previous one. A read is
  // waited for before the line is written again, as a later write may otherwise pass it.
  for (int round = 0; round < 300; ++round) {
    const uint64_t line = window_base(0, 0) + 64 * env.random.below(6);
    switch (env.random.below(6)) {
      case 0:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        if (!env.wait_op(env.host_read(0, 2, line, 64))) return env.error();
        break;
      case 1:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        env.host_write(0, 1, line + 8, random_bytes(env.random, 32));
        if (!env.wait_op(env.host_read(0, 3, line, 64))) return env.error();
        break;
      case 2:
        env.reg_write(0, reg::kFlushReq, static_cast<uint32_t>(round));
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        env.reg_write(0, reg::kFlushReq, static_cast<uint32_t>(round) | 0x8000);
        break;
      case 3:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        env.reg_read(0, reg::kFlushSync, 4);
        break;
      case 4:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        env.reg_write(0, reg::kFlushReq, static_cast<uint32_t>(round));
        env.reg_write(0, reg::kFlushReq, static_cast<uint32_t>(round) | 0x4000);
        break;
      default:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        for (int flush = 0; flush < 6; ++flush) env.reg_write(0, reg::kFlushReq, static_cast<uint32_t>(flush));
        break;
    }
    if (env.random.chance(0.2)) env.run(env.random.range(1, 400));
  }
  return finish(env);
}

std::string random_traffic(TestRun& run, bool errors) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.002;
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 6);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) {
      env.setup_group(host, group, static_cast<uint16_t>(env.random.chance(0.5) ? 0 : env.random.below(64)));
    }
  }
  if (!env.error().empty()) return env.error();

  for (int host = 0; host < kHosts; ++host) {
    env.host[host]->b_ready = 0.7;
    env.host[host]->r_ready = 0.7;
    env.host[host]->w_gap = 0.1;
    env.host[host]->address_gap = 0.1;
    env.host_memory[host]->aw_ready = 0.6;
    env.host_memory[host]->w_ready = 0.6;
    env.host_memory[host]->b_error = 0.05;
  }
  env.fabric->r_latency_min = 20;
  env.fabric->r_latency_max = 300;
  env.fabric->interleave_reads = env.random.chance(0.5);
  env.fabric->aw_ready = 0.8;
  env.fabric->w_ready = 0.8;
  env.fabric->ar_ready = 0.8;
  if (errors) {
    env.fabric->b_error = 0.02;
    env.fabric->r_error = 0.01;
    env.scoreboard.persistent_errors_expected = true;
    env.scoreboard.read_errors_expected = true;
  }

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 0; host < kHosts; ++host) {
    traffic.push_back(std::make_unique<RandomTraffic>(env, host, 6, 1500));
    traffic.back()->fault_percent = 2;
    if (errors) traffic.back()->clear_percent = 2;
  }
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };
  const bool done = env.run_until(
      [&] {
        return std::all_of(traffic.begin(), traffic.end(), [](const auto& source) { return source->done(); });
      },
      400000);
  env.on_cycle = nullptr;
  if (!done) return stuck(env, "random traffic did not finish within 400000 cycles");

  // last flush of every group, so each group ends with a record
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.reg_write(host, reg::kFlushReq, (uint32_t(group) << 16) | 0xEE);
  }
  std::string result = finish(env);
  if (!result.empty()) return result;
  run.figures.push_back("flushes: " + std::to_string(env.scoreboard.success_flushes()) + " success, " +
                        std::to_string(env.scoreboard.error_flushes()) + " error; snapshots checked: " +
                        std::to_string(env.scoreboard.snapshots_checked()));
  if (env.scoreboard.snapshots_checked() == 0) return "no power-fail snapshot was taken";
  return {};
}

std::string test_random_mixed(TestRun& run) { return random_traffic(run, false); }
std::string test_random_errors(TestRun& run) { return random_traffic(run, true); }

std::string test_reset_midtraffic(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  if (!env.error().empty()) return env.error();

  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 0; host < kHosts; ++host) traffic.push_back(std::make_unique<RandomTraffic>(env, host, 4, 100000));
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };
  env.run(2000 + env.random.below(1000));
  env.on_cycle = nullptr;
  if (!env.error().empty()) return env.error();

  // reset with traffic in flight, ports quiet while it is low
  env.assert_reset();
  env.run(5 + env.random.below(10));
  if (!env.error().empty()) return env.error();
  env.release_reset();

  // accesses presented in the first cycle after reset
  std::array<OpPtr, kHosts> first{};
  first[0] = env.host_write(0, 0x12, window_base(0, 0) + 0x80, random_bytes(env.random, 32));
  for (int host = 1; host < kHosts; ++host) first[host] = env.reg_read(host, reg::kHostInfo, 0x11);
  ApbOpPtr apb = env.apb(reg::kApbHostBase + reg::kApbWinEn, false, 0);
  for (int host = 0; host < kHosts; ++host) {
    if (!env.wait_op(first[host], 2000)) return env.error();
  }
  if (!env.run_until([&] { return apb->done; }, 200)) return "APB read after reset never completed";
  if (apb->rdata != 0 || apb->slverr) return "WIN_EN of host 0 not back to zero after reset";

  // back to service
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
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
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x1234);
  return finish(env);
}

// design review cases

bool wait_records(Env& env, int host, int group, uint64_t count, uint64_t timeout = 5000) {
  return env.run_until([&] { return env.scoreboard.records(host, group) >= count; }, timeout);
}

std::string status_text(uint32_t seq, uint32_t seen, uint32_t expected) {
  return "flush " + std::to_string(seq) + " reports status " + std::to_string(seen) + ", expected " +
         std::to_string(expected);
}

std::string test_same_line(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 1);
  if (!env.error().empty()) return env.error();

  // short memory latency, so that retires land in the cycles of new requests to the same lines
  env.fabric->b_latency_min = 2;
  env.fabric->b_latency_max = 24;
  env.fabric->r_latency_min = 4;
  env.fabric->r_latency_max = 30;

  // four lines of one bucket region. A lost increment wraps a line count and hangs the next read.
  for (int round = 0; round < 400; ++round) {
    const uint64_t line = window_base(0, 0) + 64 * env.random.below(4);
    OpPtr read;
    switch (env.random.below(3)) {
      case 0:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        read = env.host_read(0, 2, line, 64);
        break;
      case 1:
        env.host_write(0, 1, line, random_bytes(env.random, 64));
        env.host_write(0, 1, line + 16, random_bytes(env.random, 32));
        read = env.host_read(0, 3, line, 64);
        break;
      default:
        for (int write = 0; write < 8; ++write) env.host_write(0, write % 2, line, random_bytes(env.random, 64));
        read = env.host_read(0, 4, line, 64);
        break;
    }
    if (!env.wait_op(read, 4000)) return env.error();
  }
  return finish(env);
}

std::string test_flush_write_order(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.01;
  env.start();
  map_windows(env, 0, 1);
  env.setup_group(0, 0, 0);

  // host 1 reads host 0's memory through its window 1
  WindowSetup peer;
  peer.base = window_base(1, 1);
  peer.size_log2 = kWindowSizeLog2;
  peer.xlat = window_xlat(0, 0);
  peer.write = false;
  peer.persistent = false;
  env.map_window(1, 1, peer);
  if (!env.error().empty()) return env.error();
  env.fabric->b_latency_min = 300;
  env.fabric->b_latency_max = 400;

  // FLUSH, W, FLUSH back to back: the second flush must wait for W
  uint32_t seq = 0;
  for (int round = 0; round < 8; ++round) {
    env.reg_write(0, reg::kFlushReq, 0x100 + round);
    OpPtr write = env.host_write(0, 1, window_base(0, 0) + round * 256, random_bytes(env.random, 256));
    env.reg_write(0, reg::kFlushReq, 0x200 + round);
    seq += 2;
    if (!env.run_until([&] { return env.scoreboard.record_status(0, 0, seq) != 0; }, 5000))
      return env.error().empty() ? "no record for flush " + std::to_string(seq) : env.error();
    const uint64_t b_cycle = env.scoreboard.host_write_b_cycle(0, write->record);
    if (b_cycle == 0 || env.scoreboard.last_record_aw_cycle(0, 0) < b_cycle)
      return "flush " + std::to_string(seq) + " completed before the memory B of the write accepted right before it";
    if (env.scoreboard.record_status(0, 0, seq) != 1) return status_text(seq, env.scoreboard.record_status(0, 0, seq), 1);
  }

  // W then DB_SET back to back: the peer woken by the doorbell reads the new data
  for (int round = 0; round < 4; ++round) {
    const uint64_t offset = 0x4000 + round * 64;
    const std::vector<uint8_t> payload = random_bytes(env.random, 64);
    OpPtr write = env.host_write(0, 2, window_base(0, 0) + offset, payload);
    env.reg_write(0, reg::kDoorbell + 0x20 + 4 * 1, 1u << round);
    uint32_t doorbell = 0;
    uint64_t seen = 0;
    for (int poll = 0; poll < 2000 && !((doorbell >> round) & 1); ++poll) {
      OpPtr read = env.reg_read(1, reg::kDoorbell);
      if (!env.wait_op(read)) return env.error();
      doorbell = Env::read_word(read);
      seen = read->done_cycle;
    }
    if (!((doorbell >> round) & 1)) return "doorbell bit " + std::to_string(round) + " never reached host 1";
    const uint64_t b_cycle = env.scoreboard.host_write_b_cycle(0, write->record);
    if (b_cycle == 0 || b_cycle > seen)
      return "host 1 saw doorbell bit " + std::to_string(round) + " before the memory B of the write ahead of it";
    OpPtr read = env.host_read(1, 5, window_base(1, 1) + offset, 64);
    if (!env.wait_op(read)) return env.error();
    for (size_t byte = 0; byte < payload.size(); ++byte) {
      if (read->rdata[byte] != payload[byte]) return "peer read after the doorbell differs at byte " + std::to_string(byte);
    }
    env.reg_write(1, reg::kDoorbell + 0x4, 1u << round);
  }
  return finish(env);
}

std::string test_error_after_clear(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 1);
  env.setup_group(0, 0, 0);
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;

  const uint64_t memory = window_xlat(0, 0);
  std::vector<uint64_t> failing;
  bool hold_five = true;
  bool hold_lost = true;
  env.fabric->fail_b = [&](const MemWrite& write) {
    return std::find(failing.begin(), failing.end(), write.addr) != failing.end();
  };
  env.fabric->hold_b = [&](const MemWrite& write) {
    return (hold_five && write.addr == memory + (5ull << 12)) || (hold_lost && write.addr == memory + (6ull << 12));
  };
  const uint32_t group_err = reg::kGroupBase + reg::kGroupErr;
  auto page = [&](int index) { return window_base(0, 0) + (uint64_t(index) << 12); };

  // flushes 1 to 3 clean, flush 4 covers a failed write and sets GRP_ERR
  for (uint32_t seq = 1; seq <= 4; ++seq) {
    if (seq == 4) failing.push_back(memory + (4ull << 12));
    env.host_write(0, 1, page(seq), random_bytes(env.random, 256));
    env.reg_write(0, reg::kFlushReq, seq);
    if (!wait_records(env, 0, 0, seq)) return env.error().empty() ? "no record for flush " + std::to_string(seq) : env.error();
  }
  if (env.scoreboard.record_status(0, 0, 4) != 2) return status_text(4, env.scoreboard.record_status(0, 0, 4), 2);
  if (env.reg_read_wait(0, group_err) != 1 && env.error().empty()) return "GRP_ERR not set by the failed write";

  // flush 5 pending on a held write, a clear recorded with sequence 6, then write X fails in epoch 6
  env.host_write(0, 1, page(5), random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, 5);
  env.reg_write(0, group_err, 1);
  failing.push_back(memory + (6ull << 12));
  OpPtr lost = env.host_write(0, 1, page(6), random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, 6);
  OpPtr sync = env.reg_read(0, reg::kFlushSync, 9);
  if (!env.run_until([&] { return sync->accepted; }, 2000)) return "FLUSH_SYNC 7 not accepted";
  env.run(600);
  if (env.scoreboard.records(0, 0) != 4) return "a flush completed while flush 5 waits for its write";
  hold_five = false;
  if (!wait_records(env, 0, 0, 5)) return env.error().empty() ? "no record for flush 5" : env.error();
  hold_lost = false;
  if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(0, lost->record) != 0; }, 5000))
    return env.error().empty() ? "write X never got its memory B" : env.error();

  // flush 5 sees GRP_ERR, flush 6 its own epoch, flush 7 the error that arrived after the clear
  if (!wait_records(env, 0, 0, 6)) return env.error().empty() ? "no record for flush 6" : env.error();
  if (!env.wait_op(sync)) return env.error();
  for (uint32_t seq = 5; seq <= 6; ++seq) {
    if (env.scoreboard.record_status(0, 0, seq) != 2) return status_text(seq, env.scoreboard.record_status(0, 0, seq), 2);
  }
  if (Env::read_word(sync) != 0x00020007u)
    return "FLUSH_SYNC 7 returned " + std::to_string(Env::read_word(sync)) + ", expected sequence 7 with error";
  if (env.reg_read_wait(0, group_err) != 1 && env.error().empty())
    return "GRP_ERR clear after the clear was applied, although write X failed after it was recorded";

  // a clear with nothing pending takes effect, and the next flush succeeds
  env.reg_write(0, group_err, 1);
  env.host_write(0, 1, page(8), random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, 8);
  if (!wait_records(env, 0, 0, 7)) return env.error().empty() ? "no record for flush 8" : env.error();
  if (env.scoreboard.record_status(0, 0, 8) != 1) return status_text(8, env.scoreboard.record_status(0, 0, 8), 1);
  if (env.reg_read_wait(0, group_err) != 0 && env.error().empty()) return "GRP_ERR still set after the second clear";
  return finish(env);
}

std::string test_nonpersistent_flush(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.02;
  env.start();
  map_windows(env, 0, 5);
  env.setup_group(0, 0, 0);
  if (!env.error().empty()) return env.error();

  // window 4 is in group 0 without the persistent bit. Its B is held, so a flush that counted it would wait.
  bool holding = true;
  uint64_t failing = ~uint64_t{0};
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && !write.persistent; };
  env.fabric->fail_b = [&](const MemWrite& write) { return write.addr == failing; };
  for (uint32_t round = 1; round <= 6; ++round) {
    holding = true;
    env.host_write(0, 1, window_base(0, 0) + round * 256, random_bytes(env.random, 256));
    OpPtr plain = env.host_write(0, 2, window_base(0, 4) + round * 256, random_bytes(env.random, 256));
    env.reg_write(0, reg::kFlushReq, round);
    if (!wait_records(env, 0, 0, round))
      return env.error().empty() ? "flush " + std::to_string(round) + " waits for a non-persistent write" : env.error();
    if (env.scoreboard.record_status(0, 0, round) != 1)
      return status_text(round, env.scoreboard.record_status(0, 0, round), 1);
    if (env.scoreboard.host_write_b_cycle(0, plain->record) != 0) return "a non-persistent write got its B while held";
    holding = false;
    if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(0, plain->record) != 0; }, 5000))
      return env.error().empty() ? "non-persistent write never got its B" : env.error();
  }

  // a memory error on a non-persistent write sets MEM_ERR, not GRP_ERR
  failing = window_xlat(0, 4) + 0x2000;
  OpPtr bad = env.host_write(0, 2, window_base(0, 4) + 0x2000, random_bytes(env.random, 64));
  if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(0, bad->record) != 0; }, 5000))
    return env.error().empty() ? "the failing write never got its memory B" : env.error();
  env.run(10);
  if (env.reg_read_wait(0, reg::kMemErr) != 1 && env.error().empty()) return "MEM_ERR not set by a non-persistent write";
  if (env.reg_read_wait(0, reg::kGroupBase + reg::kGroupErr) != 0 && env.error().empty())
    return "GRP_ERR set by a non-persistent write";
  if (env.apb_read(reg::kApbHostBase + 0x218) != 1 && env.error().empty()) return "MEM_ERR_CNT of host 0 is not 1";
  env.host_write(0, 1, window_base(0, 0) + 0x3000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, 7);
  if (!wait_records(env, 0, 0, 7)) return env.error().empty() ? "no record for flush 7" : env.error();
  if (env.scoreboard.record_status(0, 0, 7) != 1) return status_text(7, env.scoreboard.record_status(0, 0, 7), 1);
  std::string result = finish(env);
  if (!result.empty()) return result;
  if (env.scoreboard.snapshots_checked() == 0) return "no power-fail snapshot was taken";
  return {};
}

std::string test_link_cut_split(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 1;
  map_windows(env, host, 1);
  env.setup_group(host, 0, 0);
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;

  // 256 bytes at offset 0xC0: the first segment is complete after two beats, the link falls after four
  env.host[host]->w_leads_aw = false;
  env.host[host]->w_gap = 0.8;
  const uint64_t offset = 0x10C0;
  OpPtr cut = env.host_write(host, 3, window_base(host, 0) + offset, random_bytes(env.random, 256));
  if (!env.run_until([&] { return cut->accepted && cut->beats_sent >= 4; }, 2000)) return "burst did not start";
  env.set_link(host, false);
  env.run(20);
  env.set_link(host, true);
  env.run(2);
  env.host[host]->w_gap = 0.0;
  if (!env.wait_op(cut)) return env.error();
  if (cut->bresp != Resp::slverr) return "the cut write got OKAY";
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports did not drain after the link came back");

  // no byte of it reached memory
  const uint64_t memory = window_xlat(host, 0) + offset;
  for (uint64_t byte = 0; byte < 256; ++byte) {
    if (env.fabric->memory().read(memory + byte) != fabric_initial_byte(memory + byte))
      return "byte " + std::to_string(byte) + " of the cut write reached memory";
  }

  // the drop leaves WIN_BUSY, so the window can be reprogrammed
  const uint16_t block = reg::kApbHostBase + host * reg::kApbHostStride;
  env.apb_write(block + reg::kApbWinClrEn, 1);
  uint32_t busy = 1;
  for (int poll = 0; poll < 20 && (busy & 1); ++poll) busy = env.apb_read(block + reg::kApbWinBusy);
  if ((busy & 1) && env.error().empty()) return "WIN_BUSY of window 0 still set after the cut write was dropped";
  env.apb_write(block + reg::kApbWinSetEn, 1);

  // the new driver's first flush covers the drop
  env.setup_group(host, 0, 0);
  env.reg_write(host, reg::kGroupBase + reg::kGroupErr, 1);
  env.reg_write(host, reg::kFlushReq, 0x21);
  if (!wait_records(env, host, 0, 1)) return env.error().empty() ? "no record after the link came back" : env.error();
  if (env.scoreboard.last_record_status(host, 0) != 2)
    return "first flush after the cut reports status " + std::to_string(env.scoreboard.last_record_status(host, 0));
  env.host_write(host, 3, window_base(host, 0) + offset, random_bytes(env.random, 256));
  env.reg_write(host, reg::kFlushReq, 0x22);
  if (!wait_records(env, host, 0, 2)) return env.error().empty() ? "no record for the second flush" : env.error();
  if (env.scoreboard.last_record_status(host, 0) != 1) return "second flush after the cut reports error";
  return finish(env);
}

std::string test_msix_mask_late(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  map_windows(env, host, 1);
  env.setup_group(host, 0, 0);
  const uint64_t firmware_base = 0x00B000000000ull;
  const uint64_t host_base = 0x0000006600000000ull;
  const uint16_t out = 0x2000 + 0x20 * (8 * host);
  env.apb_write(out + 0x0, static_cast<uint32_t>(firmware_base) & 0xFFFFF000u);
  env.apb_write(out + 0x4, static_cast<uint32_t>(firmware_base >> 32) & 0xFFFF);
  env.apb_write(out + 0x8, 16);
  env.apb_write(out + 0xC, static_cast<uint32_t>(host_base) & 0xFFFFF000u);
  env.apb_write(out + 0x10, static_cast<uint32_t>(host_base >> 32));
  env.apb_write(0x2400 + 0x10 * host + 0x4, 1);
  if (!env.error().empty()) return env.error();

  // a firmware burst occupies the outbound master, its W held by the host
  env.host_memory[host]->w_ready = 0.0;
  const std::vector<uint8_t> payload = random_bytes(env.random, 256);
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  for (size_t index = 0; index < payload.size(); ++index) bytes.emplace_back(host_base + 0x400 + index, payload[index]);
  env.scoreboard.expect_outbound(host, 0x12, bytes);
  OpPtr burst = make_write(0x12, firmware_base + 0x400, payload, 0);
  env.firmware->submit(burst);
  if (!env.run_until([&] { return burst->accepted; }, 500)) return "firmware burst not accepted";
  env.run(30);
  env.host_memory[host]->aw_ready = 0.0;

  // the batch closes behind it, then the vector is masked before the message is granted
  OpPtr write = env.host_write(host, 1, window_base(host, 0) + 0x100, random_bytes(env.random, 128));
  env.reg_write(host, reg::kFlushReq, 0x77);
  if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(host, write->record) != 0; }, 5000))
    return env.error().empty() ? "write never got its memory B" : env.error();
  env.run(40);
  if (env.scoreboard.records(host, 0) != 0) return "record passed the firmware burst";
  env.reg_write(host, reg::kMsixTable + 0xC, 1);
  if (env.reg_read_wait(host, reg::kMsixTable + 0xC) != 1 && env.error().empty()) return "vector 0 not masked";
  const uint64_t masked = env.cycle();
  env.host_memory[host]->aw_ready = 1.0;
  env.host_memory[host]->w_ready = 1.0;
  if (!wait_records(env, host, 0, 1)) return env.error().empty() ? "no record after the burst" : env.error();
  env.run(200);
  if (env.scoreboard.messages(host, 0) != 0)
    return "message sent for vector 0 masked at cycle " + std::to_string(masked) + ", before the record went out at " +
           std::to_string(env.scoreboard.last_record_aw_cycle(host, 0));
  const uint32_t pending = env.reg_read_wait(host, reg::kMsixPba);
  if (pending != 1 && env.error().empty()) return "MSIX_PBA reads " + std::to_string(pending) + ", expected 0x1";

  // unmask sends it
  env.reg_write(host, reg::kMsixTable + 0xC, 0);
  if (!env.run_until([&] { return env.scoreboard.messages(host, 0) == 1; }, 2000))
    return env.error().empty() ? "no message after unmask" : env.error();
  if (env.reg_read_wait(host, reg::kMsixPba) != 0 && env.error().empty()) return "MSIX_PBA not cleared by the message";
  if (!env.wait_op(burst)) return env.error();
  return finish(env);
}

std::string test_held_read_trackers(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  if (!env.error().empty()) return env.error();

  // the other hosts keep reading, so read trackers are scarce
  std::vector<Stream> streams;
  for (int host = 1; host < kHosts; ++host) streams.emplace_back(env, host, Pattern::reads);
  env.on_cycle = [&] {
    for (Stream& source : streams) source.top_up();
  };

  // read of X held behind its write, then more reads with the same ID than the host has trackers
  const uint64_t line = window_base(0, 0) + 0x40000;
  uint64_t release = ~uint64_t{0};
  env.fabric->hold_b = [&](const MemWrite& write) {
    return write.addr == window_xlat(0, 0) + 0x40000 && env.cycle() < release;
  };
  env.host_write(0, 1, line, random_bytes(env.random, 256));
  std::vector<OpPtr> reads;
  reads.push_back(env.host_read(0, 5, line, 256));
  for (int index = 0; index < 96; ++index) reads.push_back(env.host_read(0, 5, line + 0x1000 + index * 256, 256));
  env.run(3000);
  if (reads.front()->done) return "read completed ahead of the write it must wait for";
  release = env.cycle();
  for (const OpPtr& read : reads) {
    if (!env.wait_op(read, 20000)) return env.error();
  }
  env.on_cycle = nullptr;
  return finish(env);
}

std::string test_link_short_drop(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 1;
  map_windows(env, host, 2);
  env.setup_group(host, 0, 0);
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;
  env.fabric->b_latency_min = 2;
  env.fabric->b_latency_max = 6;

  // write A at memory with its B held
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == window_xlat(host, 0); };
  OpPtr older = env.host_write(host, 0, window_base(host, 0), random_bytes(env.random, 256));
  if (!env.wait_op(older)) return env.error();
  env.run(60);

  // D1 to D3 accepted, their W beats still coming when the link falls for a few cycles
  env.host[host]->w_leads_aw = false;
  env.host[host]->w_gap = 0.97;
  std::vector<OpPtr> dropped;
  for (int index = 1; index <= 3; ++index)
    dropped.push_back(env.host_write(host, index, window_base(host, 0) + index * 0x1000, random_bytes(env.random, 256)));
  if (!env.run_until([&] { return dropped.back()->accepted; }, 500)) return "D3 not accepted";
  if (dropped.front()->beats_sent > dropped.front()->len) return "D1 complete before the link fell";
  env.set_link(host, false);
  env.run(3);
  env.set_link(host, true);
  env.run(2);
  env.host[host]->w_gap = 0.0;

  // new write E in group 1, its B due right after A's
  const std::vector<uint8_t> payload = random_bytes(env.random, 256);
  OpPtr fresh = env.host_write(host, 0, window_base(host, 1) + 0x2000, payload);
  if (!env.wait_op(fresh)) return env.error();
  env.run(100);
  holding = false;
  for (const OpPtr& op : dropped) {
    if (!env.wait_op(op)) return env.error();
    if (op->bresp != Resp::slverr) return "write cut by the link-down got OKAY";
  }

  // group 0 reports the drops, group 1 succeeds only after E's B
  env.setup_group(host, 0, 0);
  env.setup_group(host, 1, 0);
  env.reg_write(host, reg::kFlushReq, 0x31);
  env.reg_write(host, reg::kFlushReq, (1u << 16) | 0x32);
  if (!wait_records(env, host, 0, 1) || !wait_records(env, host, 1, 1))
    return env.error().empty() ? "no records after the link came back" : env.error();
  if (env.scoreboard.last_record_status(host, 0) != 2) return "flush over the dropped writes reports success";
  if (env.scoreboard.last_record_status(host, 1) != 1) return "flush over write E reports error";
  std::string result = finish(env);
  if (!result.empty()) return result;
  for (size_t byte = 0; byte < payload.size(); ++byte) {
    if (env.fabric->memory().read(window_xlat(host, 1) + 0x2000 + byte) != payload[byte])
      return "write E missing from memory at byte " + std::to_string(byte);
  }
  return {};
}

std::string test_record_move(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 2);
  env.setup_group(0, 0, 0);
  if (!env.error().empty()) return env.error();

  // DB_SET waits for a write of group 1 whose B is held
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == window_xlat(0, 1); };
  env.host_write(0, 1, window_base(0, 1), random_bytes(env.random, 256));
  env.reg_write(0, reg::kDoorbell + 0x20 + 4 * 1, 0x80);
  const uint64_t moved = record_address(0, 0) + 0x80;
  env.reg_write(0, reg::kGroupBase + reg::kRecordLo, static_cast<uint32_t>(moved));
  env.reg_write(0, reg::kFlushReq, 0x44);

  // the flush of group 0 is not held behind the doorbell, and its record goes to the new address
  if (!wait_records(env, 0, 0, 1)) return env.error().empty() ? "the flush waited behind DB_SET" : env.error();
  if (env.reg_read_wait(1, reg::kDoorbell) != 0 && env.error().empty()) return "DB_SET took effect before the write's B";
  holding = false;
  uint32_t doorbell = 0;
  for (int poll = 0; poll < 200 && doorbell == 0; ++poll) doorbell = env.reg_read_wait(1, reg::kDoorbell);
  if (doorbell != 0x80 && env.error().empty()) return "DB of host 1 reads " + std::to_string(doorbell) + ", expected 0x80";
  return finish(env);
}

std::string test_link_stale_ops(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  map_windows(env, host, 1);
  env.setup_group(host, 0, 0);
  if (!env.error().empty()) return env.error();

  // four flushes pending on a held write, a fifth waiting, register writes behind it
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == window_xlat(host, 0); };
  env.host_write(host, 1, window_base(host, 0), random_bytes(env.random, 256));
  for (uint32_t tag = 1; tag <= 5; ++tag) env.reg_write(host, reg::kFlushReq, tag);
  std::vector<OpPtr> stale = {
      env.reg_write(host, reg::kGroupBase + reg::kRecordLo, static_cast<uint32_t>(record_address(host, 3))),
      env.reg_write(host, reg::kScratchpad + 4 * 9, 0x5A5A0009u),
      env.reg_write(host, reg::kDoorbell + 0x20 + 4 * 3, 0x10),
      env.reg_write(host, reg::kDoorbell + 0x10, 0xFFFFFFFFu),
  };
  env.run_until([&] { return std::all_of(stale.begin(), stale.end(), [](const OpPtr& op) { return op->done; }); }, 1000);
  if (!env.error().empty()) return env.error();
  if (env.scoreboard.records(host, 0) != 0) return "a flush completed before the held write's B";

  // short link-down, then the new driver sets the group up again
  env.set_link(host, false);
  env.run(10);
  env.set_link(host, true);
  env.run(2);
  const uint32_t block = reg::kGroupBase;
  const uint32_t entry = reg::kMsixTable;
  env.reg_write(host, block + reg::kRecordLo, static_cast<uint32_t>(record_address(host, 0)));
  env.reg_write(host, block + reg::kRecordHi, static_cast<uint32_t>(record_address(host, 0) >> 32));
  env.reg_write(host, entry + 0x0, static_cast<uint32_t>(msix_address(host, 0)));
  env.reg_write(host, entry + 0x4, static_cast<uint32_t>(msix_address(host, 0) >> 32));
  env.reg_write(host, entry + 0x8, msix_data(host, 0));
  OpPtr unmask = env.reg_write(host, entry + 0xC, 0);
  env.run(50);
  holding = false;
  if (!env.wait_op(unmask)) return env.error();

  // the old flushes complete silently and the old register writes have no effect
  uint32_t seq = 0;
  for (int poll = 0; poll < 400 && (seq >> 16) != 5; ++poll) seq = env.reg_read_wait(host, reg::kGroupBase + reg::kGroupSeq);
  if (seq != 0x00050005u && env.error().empty()) return "GRP_SEQ reads " + std::to_string(seq) + ", expected 5 and 5";
  if (env.scoreboard.records(host, 0) != 0 || env.scoreboard.messages(host, 0) != 0)
    return "a flush accepted before the link-down wrote a record or message";
  const uint32_t record = env.reg_read_wait(host, reg::kGroupBase + reg::kRecordLo);
  if (record != static_cast<uint32_t>(record_address(host, 0)) && env.error().empty())
    return "GRP_RECORD_LO took the value written before the link-down";
  if (env.reg_read_wait(host, reg::kDoorbell + 0x8) != 0xFFFFFFFFu && env.error().empty())
    return "DB_MASK_CLR written before the link-down took effect";
  if (env.reg_read_wait(3, reg::kDoorbell) != 0 && env.error().empty())
    return "DB_SET written before the link-down rang host 3";
  if (env.apb_read(reg::kApbScratchpad + 4 * 9) != 0 && env.error().empty())
    return "SPAD write from before the link-down took effect";

  // the next flush gets sequence 6 and a record at the new driver's address
  env.host_write(host, 1, window_base(host, 0) + 0x1000, random_bytes(env.random, 256));
  env.reg_write(host, reg::kFlushReq, 6);
  if (!wait_records(env, host, 0, 1)) return env.error().empty() ? "no record for the new driver's flush" : env.error();
  if (env.scoreboard.record_status(host, 0, 6) != 1) return status_text(6, env.scoreboard.record_status(host, 0, 6), 1);
  return finish(env);
}

// every register through the software header
std::string check_host_registers(Env& env, int host, const char* when) {
  std::vector<std::pair<uint32_t, uint32_t>> expected = {
      {GDV_HREG_ID, GDV_BLOCK_ID},
      {GDV_HREG_HOST_INFO, static_cast<uint32_t>(host)},
      {GDV_HREG_FLUSH_REQ, 0},
      {GDV_HREG_MEM_ERR, GDV_HREG_MEM_ERR_RESET},
      {GDV_HREG_DB, GDV_HREG_DB_RESET},
      {GDV_HREG_DB_CLR, 0},
      {GDV_HREG_DB_MASK, GDV_HREG_DB_MASK_RESET},
      {GDV_HREG_DB_MASK_SET, 0},
      {GDV_HREG_DB_MASK_CLR, 0},
      {GDV_HREG_FAULT_POP, 0},
      {GDV_HREG_FAULT_COUNT, GDV_HREG_FAULT_COUNT_RESET},
      {GDV_HREG_FAULT_OVF, GDV_HREG_FAULT_OVF_RESET},
      {GDV_HREG_MSIX_PBA, GDV_HREG_MSIX_PBA_RESET},
  };
  for (uint32_t group = 0; group < GDV_NUM_GROUPS; ++group) {
    expected.push_back({GDV_HREG_GRP_RECORD_LO(group), GDV_HREG_GRP_RECORD_LO_RESET});
    expected.push_back({GDV_HREG_GRP_RECORD_HI(group), GDV_HREG_GRP_RECORD_HI_RESET});
    expected.push_back({GDV_HREG_GRP_COALESCE(group), GDV_HREG_GRP_COALESCE_RESET});
    expected.push_back({GDV_HREG_GRP_ERR(group), GDV_HREG_GRP_ERR_RESET});
    expected.push_back({GDV_HREG_GRP_SEQ(group), GDV_HREG_GRP_SEQ_RESET});
  }
  for (uint32_t peer = 0; peer < GDV_NUM_HOSTS; ++peer) expected.push_back({GDV_HREG_DB_SET(peer), 0});
  for (uint32_t word = 0; word < 4; ++word) expected.push_back({GDV_HREG_FAULT_HEAD(word), GDV_HREG_FAULT_HEAD_RESET});
  for (uint32_t vector = 0; vector < GDV_NUM_VECTORS; ++vector) {
    expected.push_back({GDV_HREG_MSIX_ADDR_LO(vector), GDV_HREG_MSIX_ADDR_LO_RESET});
    expected.push_back({GDV_HREG_MSIX_ADDR_HI(vector), GDV_HREG_MSIX_ADDR_HI_RESET});
    expected.push_back({GDV_HREG_MSIX_DATA(vector), GDV_HREG_MSIX_DATA_RESET});
    expected.push_back({GDV_HREG_MSIX_CTRL(vector), GDV_HREG_MSIX_CTRL_RESET});
  }
  std::vector<OpPtr> reads;
  for (const auto& entry : expected) reads.push_back(env.reg_read(host, entry.first));
  for (size_t index = 0; index < reads.size(); ++index) {
    if (!env.wait_op(reads[index])) return env.error();
    const uint32_t value = Env::read_word(reads[index]);
    if (value != expected[index].second) {
      char text[128];
      std::snprintf(text, sizeof text, "host %d register 0x%03x reads 0x%08x %s, expected 0x%08x", host,
                    expected[index].first, value, when, expected[index].second);
      return text;
    }
  }
  return {};
}

std::string test_reset_values(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) {
    std::string result = check_host_registers(env, host, "after reset");
    if (!result.empty()) return result;
  }

  // management file
  std::vector<std::pair<uint16_t, uint32_t>> expected = {
      {GDV_AREG_ID, GDV_BLOCK_ID},
      {GDV_AREG_LINK_STATUS, GDV_LINK_STATUS_MASK},
      {GDV_AREG_OUT_MISS, 0},
      {GDV_AREG_OUT_MISS_ADDR_LO, 0},
      {GDV_AREG_OUT_MISS_ADDR_HI, 0},
  };
  for (uint32_t index = 0; index < GDV_NUM_SCRATCHPADS; ++index) expected.push_back({GDV_AREG_SPAD(index), 0});
  for (uint32_t host = 0; host < GDV_NUM_HOSTS; ++host) {
    expected.push_back({GDV_AREG_DRR_WEIGHT(host), GDV_AREG_DRR_WEIGHT_RESET});
    for (uint32_t window = 0; window < GDV_NUM_WINDOWS; ++window) {
      expected.push_back({GDV_AREG_WIN_BASE_LO(host, window), 0});
      expected.push_back({GDV_AREG_WIN_BASE_HI(host, window), 0});
      expected.push_back({GDV_AREG_WIN_SIZE(host, window), GDV_AREG_WIN_SIZE_RESET});
      expected.push_back({GDV_AREG_WIN_XLAT_LO(host, window), 0});
      expected.push_back({GDV_AREG_WIN_XLAT_HI(host, window), 0});
      expected.push_back({GDV_AREG_WIN_ATTR(host, window), 0});
    }
    for (uint16_t offset : {GDV_AREG_WIN_EN(host), GDV_AREG_WIN_SET_EN(host), GDV_AREG_WIN_CLR_EN(host),
                            GDV_AREG_WIN_BUSY(host), GDV_AREG_FAULT_CNT(host), GDV_AREG_FAULT_DROP_CNT(host),
                            GDV_AREG_MEM_ERR_CNT(host), GDV_AREG_OUT_EN(host), GDV_AREG_OUT_SET_EN(host),
                            GDV_AREG_OUT_CLR_EN(host), GDV_AREG_OUT_FAULT(host)}) {
      expected.push_back({offset, 0});
    }
    for (uint32_t window = 0; window < GDV_NUM_OUT_WINDOWS; ++window) {
      expected.push_back({GDV_AREG_OUT_BASE_LO(host, window), 0});
      expected.push_back({GDV_AREG_OUT_BASE_HI(host, window), 0});
      expected.push_back({GDV_AREG_OUT_SIZE(host, window), GDV_AREG_OUT_SIZE_RESET});
      expected.push_back({GDV_AREG_OUT_XLAT_LO(host, window), 0});
      expected.push_back({GDV_AREG_OUT_XLAT_HI(host, window), 0});
    }
  }
  for (const auto& entry : expected) {
    const uint32_t value = env.apb_read(entry.first);
    if (!env.error().empty()) return env.error();
    if (value != entry.second) {
      char text[128];
      std::snprintf(text, sizeof text, "APB register 0x%04x reads 0x%08x after reset, expected 0x%08x", entry.first,
                    value, entry.second);
      return text;
    }
  }

  // a link-down returns the host file to its reset values and keeps the scratchpads
  const int host = 1;
  env.reg_write(host, GDV_HREG_GRP_RECORD_LO(1), 0x12345670u);
  env.reg_write(host, GDV_HREG_GRP_RECORD_HI(2), 0x89ABCDEFu);
  env.reg_write(host, GDV_HREG_GRP_COALESCE(3), 0x40);
  env.reg_write(host, GDV_HREG_MSIX_ADDR_LO(5), 0xFEE01000u);
  env.reg_write(host, GDV_HREG_MSIX_DATA(6), 0x66);
  env.reg_write(host, GDV_HREG_MSIX_CTRL(7), 0);
  env.reg_write(host, GDV_HREG_DB_MASK_CLR, 0xFF00u);
  env.reg_write(host, GDV_HREG_SPAD(4), 0x0BAD0004u);
  if (env.reg_read_wait(host, GDV_HREG_SPAD(4)) != 0x0BAD0004u && env.error().empty()) return "SPAD[4] write lost";
  env.set_link(host, false);
  env.run(8);
  env.set_link(host, true);
  env.run(4);
  std::string result = check_host_registers(env, host, "after a link-down");
  if (!result.empty()) return result;
  if (env.apb_read(GDV_AREG_SPAD(4)) != 0x0BAD0004u && env.error().empty()) return "SPAD[4] lost at a link-down";
  return finish(env);
}

// performance

struct StreamResult {
  uint64_t w_beats = 0;
  uint64_t r_beats = 0;
  std::array<uint64_t, kHosts> bytes{};
  std::string error;
};

// all hosts streaming; measure memory W over a window after warm-up
StreamResult stream(TestRun& run, const std::array<uint32_t, kHosts>& weights, uint64_t warmup, uint64_t cycles,
                    uint64_t hold_cycles, Pattern pattern = Pattern::aligned_writes) {
  StreamResult result;
  Env env(run.seed, run.argc, run.argv);
  env.scoreboard.check_data = false;
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  set_weights(env, weights);
  if (!env.error().empty()) {
    result.error = env.error();
    return result;
  }

  std::vector<Stream> streams;
  for (int host = 0; host < kHosts; ++host) streams.emplace_back(env, host, pattern);
  bool measuring = false;
  env.on_cycle = [&] {
    for (Stream& source : streams) source.top_up();
  };
  env.on_mem_write = [&](const MemWrite& write) {
    if (!measuring) return;
    const int host = host_of_memory(write.addr);
    if (host >= 0 && host < kHosts) result.bytes[host] += write.bytes.size();
  };

  env.run(warmup);
  const uint64_t start = env.cycle();
  const uint64_t beats_before = env.mem_w_beats;
  const uint64_t reads_before = env.mem_r_beats;
  if (hold_cycles) {
    env.fabric->hold_b = [&env, start, hold_cycles](const MemWrite& write) {
      return host_of_memory(write.addr) == 0 && env.cycle() < start + hold_cycles;
    };
  }
  measuring = true;
  env.run(cycles);
  measuring = false;
  result.w_beats = env.mem_w_beats - beats_before;
  result.r_beats = env.mem_r_beats - reads_before;
  env.on_cycle = nullptr;
  env.on_mem_write = nullptr;
  env.fabric->hold_b = nullptr;
  if (!env.error().empty()) {
    result.error = env.error();
    return result;
  }
  env.finish();
  result.error = env.error();
  return result;
}

std::string test_perf_throughput(TestRun& run) {
  const uint64_t cycles = 200000;
  StreamResult result = stream(run, {1, 1, 1, 1}, 5000, cycles, 0);
  const double utilization = 100.0 * static_cast<double>(result.w_beats) / static_cast<double>(cycles);
  run.figures.push_back("memory W utilization " + format("%.2f%%", utilization) + " over " + std::to_string(cycles) +
                        " cycles (target >= 92%)");
  if (!result.error.empty()) return result.error;
  if (utilization < 92.0) return "memory W utilization " + format("%.2f%%", utilization) + " below 92%";
  return {};
}

std::string fairness(TestRun& run, const std::array<uint32_t, kHosts>& weights) {
  StreamResult result = stream(run, weights, 5000, 100000, 0);
  uint64_t total = 0;
  uint32_t weight_sum = 0;
  for (int host = 0; host < kHosts; ++host) {
    total += result.bytes[host];
    weight_sum += weights[host];
  }
  std::string figure = "write byte shares";
  std::string failure;
  for (int host = 0; host < kHosts; ++host) {
    const double share = total ? 100.0 * static_cast<double>(result.bytes[host]) / static_cast<double>(total) : 0.0;
    const double target = 100.0 * weights[host] / weight_sum;
    figure += " host" + std::to_string(host) + " " + format("%.2f%%", share) + " (" + format("%.1f%%", target) + ")";
    if (std::fabs(share - target) > 2.0 && failure.empty())
      failure = "host " + std::to_string(host) + " share " + format("%.2f%%", share) + " is more than 2 points from " +
                format("%.1f%%", target);
  }
  run.figures.push_back(figure + ", target within 2 points");
  if (!result.error.empty()) return result.error;
  return failure;
}

std::string test_perf_fairness_equal(TestRun& run) { return fairness(run, {1, 1, 1, 1}); }
std::string test_perf_fairness_weighted(TestRun& run) { return fairness(run, {4, 2, 1, 1}); }

std::string test_perf_isolation(TestRun& run) {
  const uint64_t hold = (50000000 + kClockPeriodPs - 1) / kClockPeriodPs;
  StreamResult free_run = stream(run, {1, 1, 1, 1}, 5000, hold, 0);
  if (!free_run.error.empty()) return "run without the hold: " + free_run.error;
  StreamResult held_run = stream(run, {1, 1, 1, 1}, 5000, hold, hold);
  if (!held_run.error.empty()) return "run with the hold: " + held_run.error;

  std::string figure = "throughput of hosts 1-3 with host 0's B held " + std::to_string(hold) + " cycles vs free:";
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

std::string test_perf_unaligned(TestRun& run) {
  const uint64_t cycles = 50000;
  StreamResult result = stream(run, {1, 1, 1, 1}, 5000, cycles, 0, Pattern::unaligned_writes);
  const double utilization = 100.0 * static_cast<double>(result.w_beats) / static_cast<double>(cycles);
  run.figures.push_back("memory W utilization with 256-byte writes at offset 0xC0 " + format("%.2f%%", utilization) +
                        " over " + std::to_string(cycles) + " cycles (no target)");
  return result.error;
}

std::string test_perf_reads(TestRun& run) {
  const uint64_t cycles = 50000;
  StreamResult result = stream(run, {1, 1, 1, 1}, 5000, cycles, 0, Pattern::reads);
  const double utilization = 100.0 * static_cast<double>(result.r_beats) / static_cast<double>(cycles);
  run.figures.push_back("memory R utilization with four hosts reading 256-byte bursts " + format("%.2f%%", utilization) +
                        " over " + std::to_string(cycles) + " cycles (no target)");
  return result.error;
}

std::string test_perf_flush_latency(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 4);
  env.setup_group(0, 0, 0);
  for (int host = 0; host < kHosts; ++host) env.host_memory[host]->aw_ready = 1.0;
  if (!env.error().empty()) return env.error();

  // the target is taken at the bridge's own memory port, and the figure behind the mirroring engine is shown too
  std::map<uint64_t, uint64_t> fabric_b;
  env.fabric->on_b = [&](const MemWrite& write) { fabric_b[write.addr] = write.b_cycle; };
  uint64_t worst_record = 0;
  uint64_t worst_sync = 0;
  uint64_t worst_record_fabric = 0;
  uint64_t worst_sync_fabric = 0;
  for (int round = 0; round < 16; ++round) {
    // record path
    OpPtr write = env.host_write(0, 1, window_base(0, 0) + round * 256, random_bytes(env.random, 256));
    const uint64_t records = env.scoreboard.records(0, 0);
    env.reg_write(0, reg::kFlushReq, uint32_t(round));
    if (!env.run_until([&] { return env.scoreboard.records(0, 0) > records; }, 5000))
      return env.error().empty() ? "flush " + std::to_string(round) + " left no record" : env.error();
    const uint64_t b_cycle = env.scoreboard.host_write_b_cycle(0, write->record);
    const uint64_t aw_cycle = env.scoreboard.last_record_aw_cycle(0, 0);
    if (b_cycle == 0 || aw_cycle < b_cycle) return "record went out before the B of the write it covers";
    worst_record = std::max(worst_record, aw_cycle - b_cycle);
    worst_record_fabric = std::max(worst_record_fabric, aw_cycle - fabric_b[window_xlat(0, 0) + round * 256]);
    env.run(20);

    // held read path
    OpPtr synced = env.host_write(0, 2, window_base(0, 0) + 0x10000 + round * 256, random_bytes(env.random, 256));
    OpPtr sync = env.reg_read(0, reg::kFlushSync, 3);
    if (!env.wait_op(sync, 5000)) return env.error();
    const uint64_t sync_b = env.scoreboard.host_write_b_cycle(0, synced->record);
    if (sync_b == 0 || sync->first_response_cycle < sync_b) return "FLUSH_SYNC answered before the B of its write";
    worst_sync = std::max(worst_sync, sync->first_response_cycle - sync_b);
    worst_sync_fabric =
        std::max(worst_sync_fabric, sync->first_response_cycle - fabric_b[window_xlat(0, 0) + 0x10000 + round * 256]);
    env.run(20);
  }
  env.fabric->on_b = nullptr;
  run.figures.push_back("flush latency after the last covered B: record AW " + std::to_string(worst_record) +
                        " cycles (target <= 20), FLUSH_SYNC R " + std::to_string(worst_sync) +
                        " cycles (target <= 12)");
  run.figures.push_back("flush latency after the fabric B of the last covered write: record AW " +
                        std::to_string(worst_record_fabric) + " cycles, FLUSH_SYNC R " +
                        std::to_string(worst_sync_fabric) + " cycles (no target)");
  std::string result = finish(env);
  if (!result.empty()) return result;
  if (worst_record > 20) return "record AW " + std::to_string(worst_record) + " cycles after the last covered B";
  if (worst_sync > 12) return "FLUSH_SYNC R " + std::to_string(worst_sync) + " cycles after the last covered B";
  return {};
}

}  // namespace

const std::vector<TestEntry>& all_tests() {
  static const std::vector<TestEntry> tests = [] {
    std::vector<TestEntry> list = {
        {"smoke", test_smoke},
        {"flush_record", test_flush_record},
        {"flush_sync", test_flush_sync},
        {"faults", test_faults},
        {"hazard", test_hazard},
        {"doorbell", test_doorbell},
        {"window_reprogram", test_window_reprogram},
        {"group_error", test_group_error},
        {"msix_pending", test_msix_pending},
        {"link_down", test_link_down},
        {"outbound", test_outbound},
        {"random_mixed", test_random_mixed},
        {"random_errors", test_random_errors},
        {"reset_midtraffic", test_reset_midtraffic},
        {"same_line", test_same_line},
        {"flush_write_order", test_flush_write_order},
        {"error_after_clear", test_error_after_clear},
        {"nonpersistent_flush", test_nonpersistent_flush},
        {"link_cut_split", test_link_cut_split},
        {"msix_mask_late", test_msix_mask_late},
        {"held_read_trackers", test_held_read_trackers},
        {"link_short_drop", test_link_short_drop},
        {"record_move", test_record_move},
        {"link_stale_ops", test_link_stale_ops},
        {"reset_values", test_reset_values},
        {"perf_throughput", test_perf_throughput},
        {"perf_fairness_equal", test_perf_fairness_equal},
        {"perf_fairness_weighted", test_perf_fairness_weighted},
        {"perf_isolation", test_perf_isolation},
        {"perf_flush_latency", test_perf_flush_latency},
        {"perf_unaligned", test_perf_unaligned},
        {"perf_reads", test_perf_reads},
    };
    for (const std::vector<TestEntry>* more :
         {&register_tests(), &limit_tests(), &directed_tests(), &lookup_tests(), &drain_tests(), &mirror_system_tests(),
          &mirror_tests(), &mirror_cover_tests(), &link_rule_tests()})
      list.insert(list.end(), more->begin(), more->end());
    return list;
  }();
  return tests;
}

}  // namespace gdv
