#include "gdv_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

constexpr int kWriteTrackers = 256;
constexpr int kWriteReserve = 16;
constexpr int kWriteCap = 128;
constexpr int kReadTrackers = 128;
constexpr int kReadReserve = 8;
constexpr int kReadCap = 64;

std::string text(const char* pattern, long long value) {
  char buffer[160];
  std::snprintf(buffer, sizeof buffer, pattern, value);
  return buffer;
}

// memory writes of each host between their last W beat and B, and memory reads issued
struct PortCounts {
  std::array<int64_t, kHosts> writes{};
  std::array<int64_t, kHosts> most_writes{};
  std::array<uint64_t, kHosts> retired{};
  std::array<int64_t, kHosts> reads{};

  int64_t total_writes() const {
    int64_t sum = 0;
    for (int64_t count : writes) sum += count;
    return sum;
  }
  int64_t total_reads() const {
    int64_t sum = 0;
    for (int64_t count : reads) sum += count;
    return sum;
  }
};

void count_ports(Env& env, PortCounts& counts) {
  auto written = env.on_mem_write;
  env.on_mem_write = [&counts, written](const MemWrite& write) {
    if (written) written(write);
    if (write.id >= static_cast<uint32_t>(kHosts)) return;
    const int64_t count = ++counts.writes[write.id];
    counts.most_writes[write.id] = std::max(counts.most_writes[write.id], count);
  };
  auto retired = env.fabric->on_b;
  env.fabric->on_b = [&counts, retired](const MemWrite& write) {
    if (retired) retired(write);
    if (write.id >= static_cast<uint32_t>(kHosts)) return;
    --counts.writes[write.id];
    ++counts.retired[write.id];
  };
  auto issued = env.fabric->on_read;
  env.fabric->on_read = [&counts, issued](const MemRead& read) {
    if (issued) issued(read);
    const int host = host_of_memory(read.addr);
    if (host >= 0 && host < kHosts) ++counts.reads[host];
  };
}

// run until value() has not changed for quiet cycles
bool settle(Env& env, uint64_t quiet, uint64_t timeout, const std::function<int64_t()>& value) {
  int64_t last = value();
  uint64_t since = env.cycle();
  return env.run_until(
      [&] {
        const int64_t now = value();
        if (now != last) {
          last = now;
          since = env.cycle();
        }
        return env.cycle() - since >= quiet;
      },
      timeout);
}

std::string record_wait(Env& env, int host, int group, uint64_t count, const std::string& what) {
  if (env.run_until([&] { return env.scoreboard.records(host, group) >= count; }, 20000)) return {};
  return env.error().empty() ? "no record for " + what : env.error();
}

// Tracks each host's window writes from acceptance to memory B and its reads from acceptance to memory AR. A memory
// AR that leaves before the B of an earlier overlapping write of its host fails the test. Memory B retires the
// oldest segment of its host, as AWID is the host and the fabric keeps the order of one ID.
class ReadOrder {
 public:
  explicit ReadOrder(Env& env) : env_(env) {
    for (int host = 0; host < kHosts; ++host) {
      auto accepted = env.host[host]->on_accept;
      env.host[host]->on_accept = [this, host, accepted](const OpPtr& op) {
        if (accepted) accepted(op);
        accept(host, op);
      };
    }
    auto retired = env.fabric->on_b;
    env.fabric->on_b = [this, retired](const MemWrite& write) {
      if (retired) retired(write);
      retire(write);
    };
    auto issued = env.fabric->on_read;
    env.fabric->on_read = [this, issued](const MemRead& read) {
      if (issued) issued(read);
      issue(read);
    };
  }

  struct Read {
    uint64_t first = 0;
    uint64_t last = 0;
    uint64_t accept = 0;
    size_t oldest = 0;
    size_t newest = 0;
    int segments = 0;
    int issued = 0;
    bool overlap = false;
    bool delayed = false;
    bool held = false;
  };

  // a read counts as held once one of its memory ARs leaves more than kHeldGap cycles after its acceptance and
  // within kReleaseWindow cycles after the memory B of a write of its host that was in flight at its acceptance
  static constexpr uint64_t kHeldGap = 16;
  static constexpr uint64_t kReleaseWindow = 8;

  std::function<void(const Read&)> on_issued;
  std::string error;

 private:
  struct Write {
    uint64_t first = 0;
    uint64_t last = 0;
    int segments = 0;
    int retired = 0;
    uint64_t b_cycle = 0;
  };

  static int segment_count(uint64_t first, uint64_t last) { return static_cast<int>((last >> 8) - (first >> 8) + 1); }

  void accept(int host, const OpPtr& op) {
    if (op->user == 0 || op->record == -2 || op->record == -4) return;
    const Lookup hit = env_.scoreboard.lookup(host, op->addr, op->len, op->size, op->burst, op->user, op->write);
    if (hit.fault != Fault::none) return;
    const uint64_t first = hit.mem_addr & ~uint64_t{31};
    const uint64_t last = first + 32ull * (op->len + 1) - 1;
    if (op->write) {
      Write write;
      write.first = first;
      write.last = last;
      write.segments = segment_count(first, last);
      for (int segment = 0; segment < write.segments; ++segment) segments_[host].push_back(writes_[host].size());
      writes_[host].push_back(write);
      return;
    }
    Read read;
    read.first = first;
    read.last = last;
    read.accept = env_.cycle();
    read.oldest = oldest_[host];
    read.newest = writes_[host].size();
    read.segments = segment_count(first, last);
    reads_[host].push_back(read);
  }

  void retire(const MemWrite& write) {
    const int host = static_cast<int>(write.id);
    if (host < 0 || host >= kHosts || segments_[host].empty()) return;
    Write& entry = writes_[host][segments_[host].front()];
    segments_[host].pop_front();
    if (++entry.retired == entry.segments) entry.b_cycle = env_.cycle();
    while (oldest_[host] < writes_[host].size() &&
           writes_[host][oldest_[host]].retired == writes_[host][oldest_[host]].segments)
      ++oldest_[host];
  }

  void issue(const MemRead& ar) {
    const int host = host_of_memory(ar.addr);
    if (host < 0 || host >= kHosts) return;
    const uint64_t first = ar.addr;
    const uint64_t last = ar.addr + 64ull * (ar.len + 1) - 1;
    auto read = std::find_if(reads_[host].begin(), reads_[host].end(), [&](const Read& entry) {
      return first <= entry.last && (entry.first & ~uint64_t{63}) <= first;
    });
    if (read == reads_[host].end()) return;
    const uint64_t now = env_.cycle();
    bool released = false;
    for (size_t index = read->oldest; index < read->newest; ++index) {
      const Write& write = writes_[host][index];
      const bool overlaps = write.first <= last && first <= write.last;
      if (overlaps) read->overlap = true;
      if (overlaps && write.b_cycle == 0 && error.empty()) {
        error = "host " + std::to_string(host) + ": memory read of " + text("0x%llx", static_cast<long long>(first)) +
                " left at cycle " + std::to_string(now) + " ahead of the memory B of an earlier write to " +
                text("0x%llx", static_cast<long long>(write.first));
      }
      if (write.b_cycle != 0 && write.b_cycle <= now && now - write.b_cycle <= kReleaseWindow) released = true;
    }
    if (now - read->accept > kHeldGap) read->delayed = true;
    if (released && now - read->accept > kHeldGap) read->held = true;
    if (++read->issued == read->segments) {
      if (on_issued) on_issued(*read);
      reads_[host].erase(read);
    }
  }

  Env& env_;
  std::array<std::vector<Write>, kHosts> writes_;
  std::array<std::deque<size_t>, kHosts> segments_;
  std::array<size_t, kHosts> oldest_{};
  std::array<std::deque<Read>, kHosts> reads_;
};

std::string order_error(Env& env, const ReadOrder& order) {
  if (!env.error().empty()) return env.error();
  return order.error;
}

void setup_hosts(Env& env, int windows, const std::vector<int>& groups) {
  for (int host = 0; host < kHosts; ++host) {
    map_windows(env, host, windows);
    for (int group : groups) env.setup_group(host, group, 0);
  }
}

// trackers

std::string test_trackers_at_limits(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.002;
  env.start();
  setup_hosts(env, 1, {0});
  if (!env.error().empty()) return env.error();
  PortCounts counts;
  count_ports(env, counts);
  std::array<bool, kHosts> hold{};
  env.fabric->hold_b = [&hold](const MemWrite& write) { return write.id < kHosts && hold[write.id]; };

  std::array<uint64_t, kHosts> next{};
  auto writes = [&](int host, int count) {
    for (int index = 0; index < count; ++index, ++next[host]) {
      env.host_write(host, next[host] % 4, window_base(host, 0) + next[host] * 256, random_bytes(env.random, 256));
    }
  };
  auto pool = [&] {
    std::string line;
    for (int host = 0; host < kHosts; ++host)
      line += " host" + std::to_string(host) + " " + std::to_string(counts.writes[host]);
    return line + ", total " + std::to_string(counts.total_writes());
  };

  // host 0 at its cap with B held, the others keep writing
  hold[0] = true;
  writes(0, kWriteCap + 32);
  env.reg_write(0, reg::kFlushReq, 0x10);
  for (int host = 1; host < kHosts; ++host) writes(host, 64);
  if (!env.run_until([&] { return counts.writes[0] >= kWriteCap; }, 10000))
    return stuck(env, "host 0 never reached " + std::to_string(kWriteCap) + " writes at memory");
  if (!env.run_until(
          [&] {
            for (int host = 1; host < kHosts; ++host) {
              if (counts.retired[host] < 64) return false;
            }
            return true;
          },
          20000))
    return stuck(env, "hosts 1 to 3 stalled while host 0 sat at its cap");
  env.run(500);
  if (counts.writes[0] != kWriteCap || counts.most_writes[0] != kWriteCap)
    return "host 0 holds " + std::to_string(counts.writes[0]) + " write trackers (at most " +
           std::to_string(counts.most_writes[0]) + ") with its B held, cap " + std::to_string(kWriteCap);

  // every B held: host 1 alone leaves the reserves of hosts 2 and 3 free
  for (int host = 1; host < kHosts; ++host) hold[host] = true;
  writes(1, 120);
  if (!settle(env, 1000, 20000, [&] { return counts.writes[1]; })) return stuck(env, "host 1 did not settle");
  const int64_t alone = counts.writes[1];
  if (alone > kWriteTrackers - kWriteCap - 2 * kWriteReserve)
    return "host 1 took " + std::to_string(alone) + " write trackers next to host 0 at its cap, leaving fewer than " +
           std::to_string(kWriteReserve) + " for each of hosts 2 and 3";
  writes(2, 40);
  writes(3, 40);
  if (!settle(env, 1500, 20000, [&] { return counts.total_writes(); })) return stuck(env, "write pool did not settle");
  run.figures.push_back("write trackers with every B held:" + pool() + " (host 1 alone " + std::to_string(alone) + ")");
  if (counts.writes[0] != kWriteCap) return "host 0 left its cap with every B held:" + pool();
  for (int host = 1; host < kHosts; ++host) {
    if (counts.writes[host] < kWriteReserve) return "host " + std::to_string(host) + " below its reserve:" + pool();
    if (counts.most_writes[host] > kWriteCap) return "host " + std::to_string(host) + " above the cap:" + pool();
  }
  if (counts.total_writes() != kWriteTrackers) return "write pool not used up while every host waits:" + pool();

  // host 1 released: it finishes while host 0 stays at its cap
  hold[1] = false;
  if (!env.run_until([&] { return counts.retired[1] == next[1]; }, 20000))
    return stuck(env, "host 1 did not finish after its B were released");
  if (counts.writes[0] != kWriteCap || counts.most_writes[0] != kWriteCap)
    return "host 0 left its cap while host 1 drained:" + pool();
  for (bool& held : hold) held = false;
  if (!env.run_until([&] { return env.idle(); }, 30000)) return stuck(env, "writes did not drain after the release");
  if (!env.error().empty()) return env.error();

  // read trackers: memory data held back long enough to count every AR. 256-byte reads at offset 0xC0 take two
  // segments, so host 0 meets its tracker cap well below RD_SLOTS.
  env.fabric->r_latency_min = env.fabric->r_latency_max = 8000;
  counts.reads.fill(0);
  std::vector<OpPtr> reads;
  auto split_reads = [&](int host, int count) {
    for (int index = 0; index < count; ++index) {
      reads.push_back(env.host_read(host, 4 + index % 4, window_base(host, 0) + 0x80000 + index * 0x200 + 0xC0, 256));
    }
  };
  auto read_pool = [&] {
    std::string line;
    for (int host = 0; host < kHosts; ++host)
      line += " host" + std::to_string(host) + " " + std::to_string(counts.reads[host]);
    return line + ", total " + std::to_string(counts.total_reads());
  };
  split_reads(0, 40);
  env.run(800);
  if (counts.reads[0] != kReadCap)
    return "host 0 holds " + std::to_string(counts.reads[0]) + " read trackers, cap " + std::to_string(kReadCap);
  split_reads(1, 40);
  env.run(800);
  const int64_t reads_alone = counts.reads[1];
  if (reads_alone > kReadTrackers - kReadCap - 2 * kReadReserve)
    return "host 1 took " + std::to_string(reads_alone) +
           " read trackers next to host 0 at its cap, leaving fewer than " + std::to_string(kReadReserve) +
           " for each of hosts 2 and 3";
  split_reads(2, 12);
  split_reads(3, 12);
  env.run(800);
  run.figures.push_back("read trackers with memory data held:" + read_pool() + " (host 1 alone " +
                        std::to_string(reads_alone) + ")");
  if (counts.reads[0] != kReadCap) return "host 0 left its read cap:" + read_pool();
  for (int host = 1; host < kHosts; ++host) {
    if (counts.reads[host] < kReadReserve)
      return "host " + std::to_string(host) + " below its read reserve:" + read_pool();
  }
  if (counts.total_reads() != kReadTrackers) return "read pool not used up while every host waits:" + read_pool();
  env.fabric->r_latency_min = 60;
  env.fabric->r_latency_max = 200;
  for (const OpPtr& read : reads) {
    if (!env.wait_op(read, 30000)) return env.error();
  }

  // every host flushes what it wrote
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x20 + host);
  for (int host = 0; host < kHosts; ++host) {
    std::string result = record_wait(env, host, 0, host == 0 ? 2 : 1, "the last flush of host " + std::to_string(host));
    if (!result.empty()) return result;
    if (env.scoreboard.last_record_status(host, 0) != 1)
      return "flush of host " + std::to_string(host) + " reports error";
  }
  std::string result = finish(env);
  if (!result.empty()) return result;
  if (counts.total_writes() != 0) return "memory writes left without B at the end:" + pool();
  return {};
}

std::string test_held_reads_full(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.002;
  env.start();
  setup_hosts(env, 1, {0});
  if (!env.error().empty()) return env.error();
  ReadOrder order(env);
  PortCounts counts;
  count_ports(env, counts);
  bool holding = true;
  env.fabric->hold_b = [&holding](const MemWrite&) { return holding; };

  // per host: 16 blocks written with B held, 40 reads of their lines with one ID, then 8 reads of other lines
  std::array<std::vector<OpPtr>, kHosts> held;
  std::vector<OpPtr> further;
  for (int host = 0; host < kHosts; ++host) {
    for (int block = 0; block < 16; ++block)
      env.host_write(host, block % 4, window_base(host, 0) + block * 0x1000, random_bytes(env.random, 256));
  }
  for (int host = 0; host < kHosts; ++host) {
    for (int index = 0; index < 40; ++index) {
      held[host].push_back(
          env.host_read(host, 5, window_base(host, 0) + (index % 16) * 0x1000 + (index / 16) * 64, 64));
    }
    for (int index = 0; index < 8; ++index)
      further.push_back(env.host_read(host, 6, window_base(host, 0) + 0x40000 + index * 64, 64));
  }
  env.run(4000);
  if (!order_error(env, order).empty()) return order_error(env, order);
  for (int host = 0; host < kHosts; ++host) {
    for (const OpPtr& read : held[host]) {
      if (read->done)
        return "read of " + text("0x%llx", static_cast<long long>(read->addr)) +
               " completed with the write ahead of it held";
    }
  }
  int waited = 0;
  for (const OpPtr& read : further) waited += read->done ? 0 : 1;
  const int64_t issued = counts.total_reads();
  run.figures.push_back("with every B held: " + std::to_string(issued) + " memory reads issued, " +
                        std::to_string(waited) + " of " + std::to_string(further.size()) + " further reads waiting");
  if (issued != 0)
    return std::to_string(issued) + " memory reads issued while every read in flight is held or waits for a tracker";
  if (waited != static_cast<int>(further.size()))
    return "a further read completed with the read trackers all taken by held reads";

  // released: everything completes, one ID in order
  holding = false;
  for (int host = 0; host < kHosts; ++host) {
    for (const OpPtr& read : held[host]) {
      if (!env.wait_op(read, 30000)) return env.error();
    }
    for (size_t index = 1; index < held[host].size(); ++index) {
      if (held[host][index]->done_cycle < held[host][index - 1]->done_cycle)
        return "host " + std::to_string(host) + ": reads with ID 5 completed out of order";
    }
  }
  for (const OpPtr& read : further) {
    if (!env.wait_op(read, 30000)) return env.error();
  }
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x30 + host);
  for (int host = 0; host < kHosts; ++host) {
    std::string result = record_wait(env, host, 0, 1, "the flush of host " + std::to_string(host));
    if (!result.empty()) return result;
  }
  std::string result = finish(env);
  if (!result.empty()) return result;
  return order.error;
}

std::string test_counters_max(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.002;
  env.start();
  map_windows(env, 0, 2);
  map_windows(env, 1, 4);
  env.setup_group(0, 0, 0);
  env.setup_group(0, 1, 0);
  env.setup_group(1, 3, 0);
  if (!env.error().empty()) return env.error();
  ReadOrder order(env);
  PortCounts counts;
  count_ports(env, counts);
  bool holding = true;
  env.fabric->hold_b = [&holding](const MemWrite&) { return holding; };

  // host 0 fills one line in one epoch of group 0 past its cap, then host 1 one line of group 3
  const uint64_t line = window_base(0, 0) + 0x2040;
  for (int index = 0; index < kWriteCap + 16; ++index) env.host_write(0, index % 8, line, random_bytes(env.random, 64));
  OpPtr line_read = env.host_read(0, 9, line, 64);
  env.reg_write(0, reg::kFlushReq, 0x101);
  if (!settle(env, 1000, 20000, [&] { return counts.writes[0]; })) return stuck(env, "host 0 did not settle");
  const uint64_t peer_line = window_base(1, 3) + 0x80;
  for (int index = 0; index < 120; ++index) env.host_write(1, index % 8, peer_line, random_bytes(env.random, 64));
  OpPtr peer_read = env.host_read(1, 9, peer_line, 64);
  OpPtr peer_sync = env.reg_read(1, reg::kFlushSync + 4 * 3, 10);
  if (!settle(env, 1500, 20000, [&] { return counts.total_writes(); })) return stuck(env, "writes did not settle");
  run.figures.push_back("writes at memory on one line with B held: host 0 " + std::to_string(counts.writes[0]) +
                        ", host 1 " + std::to_string(counts.writes[1]));
  if (counts.writes[0] != kWriteCap)
    return "host 0 holds " + std::to_string(counts.writes[0]) + " writes to one line, expected its cap";
  if (counts.writes[1] > kWriteTrackers - kWriteCap - 2 * kWriteReserve)
    return "host 1 holds " + std::to_string(counts.writes[1]) + " write trackers next to host 0 at its cap";
  if (line_read->done || peer_read->done) return "read of a line completed ahead of the writes held on it";
  if (peer_sync->done || env.scoreboard.records(0, 0) != 0) return "flush completed with its epoch held";
  holding = false;
  if (!env.wait_op(line_read, 30000) || !env.wait_op(peer_read, 30000) || !env.wait_op(peer_sync, 30000))
    return env.error();
  if (Env::read_word(peer_sync) != 0x00010001u)
    return "FLUSH_SYNC of host 1 returned " + text("0x%08llx", Env::read_word(peer_sync)) +
           ", expected sequence 1 with success";
  std::string result = record_wait(env, 0, 0, 1, "the flush over 144 writes to one line");
  if (!result.empty()) return result;
  if (env.scoreboard.record_status(0, 0, 1) != 1) return "flush over 144 writes to one line reports error";
  if (!env.run_until([&] { return env.idle(); }, 30000)) return stuck(env, "one-line writes did not drain");

  // one 256-byte block of group 1: four lines at the cap, one epoch closed by FLUSH_SYNC
  holding = true;
  const uint64_t block = window_base(0, 1) + 0x3000;
  for (int index = 0; index < kWriteCap + 8; ++index)
    env.host_write(0, index % 8, block, random_bytes(env.random, 256));
  OpPtr sync = env.reg_read(0, reg::kFlushSync + 4 * 1, 11);
  std::vector<OpPtr> block_reads;
  for (int part = 0; part < 4; ++part) block_reads.push_back(env.host_read(0, 12, block + 64 * part, 64));
  if (!settle(env, 1500, 20000, [&] { return counts.writes[0]; })) return stuck(env, "block writes did not settle");
  if (counts.writes[0] != kWriteCap)
    return "host 0 holds " + std::to_string(counts.writes[0]) + " writes to one block, expected its cap";
  for (const OpPtr& read : block_reads) {
    if (read->done) return "read of the block completed ahead of the writes held on it";
  }
  holding = false;
  if (!env.wait_op(sync, 30000)) return env.error();
  if (Env::read_word(sync) != 0x00010001u)
    return "FLUSH_SYNC of group 1 returned " + text("0x%08llx", Env::read_word(sync)) +
           ", expected sequence 1 with success";
  for (const OpPtr& read : block_reads) {
    if (!env.wait_op(read, 30000)) return env.error();
  }
  if (!env.run_until([&] { return env.idle(); }, 30000)) return stuck(env, "block writes did not drain");

  // counters back at zero: a lone read of each line passes, and a new write and read meet as usual
  for (uint64_t address : {line, block, block + 0xC0}) {
    if (!env.wait_op(env.host_read(0, 13, address, 64), 2000)) return env.error();
  }
  env.host_write(0, 1, line, random_bytes(env.random, 64));
  if (!env.wait_op(env.host_read(0, 13, line, 64), 4000)) return env.error();
  env.reg_write(0, reg::kFlushReq, 0x102);
  result = record_wait(env, 0, 0, 2, "the last flush of group 0");
  if (!result.empty()) return result;
  result = finish(env);
  if (!result.empty()) return result;
  return order.error;
}

// flushes

std::string test_sequence_wrap(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.00003;
  env.start();
  const int host = 0;
  const int group = 1;
  const uint16_t coalesce = 48;
  map_windows(env, host, 2);
  env.setup_group(host, group, coalesce, false);
  if (!env.error().empty()) return env.error();
  const uint32_t group_seq = reg::kGroupBase + reg::kGroupStride * group + reg::kGroupSeq;

  // flush n gets sequence n modulo 2^16, and records are also checked here against that count
  const uint64_t wrap = 0x10000;
  uint64_t issued = 0;
  uint64_t last_record = 0;
  uint64_t records = 0;
  std::string error;
  auto tag_of = [](uint64_t number) { return static_cast<uint32_t>((number * 0x9E37u + 0x11u) & 0xFFFFu); };
  auto landed = env.host_memory[host]->on_write;
  env.host_memory[host]->on_write = [&, landed](const LandedWrite& write) {
    landed(write);
    if (write.id != 0x100 || write.bytes.size() != 16 || write.bytes.front().first != record_address(host, group))
      return;
    uint32_t words[4] = {};
    for (int byte = 0; byte < 16; ++byte) words[byte / 4] |= uint32_t{write.bytes[byte].second} << (8 * (byte % 4));
    const uint64_t seq = words[1];
    uint64_t number = last_record + 1;
    while (number <= issued && (number & 0xFFFF) != seq) ++number;
    if (error.empty()) {
      if (number > issued) {
        error = "record with sequence " + std::to_string(seq) + " after record " + std::to_string(last_record) +
                " of " + std::to_string(issued) + " flushes";
      } else if ((words[0] & 0xFFFF) != tag_of(number) || (words[0] >> 24) != 1) {
        error = "record of flush " + std::to_string(number) + " has word 0 " + text("0x%08llx", words[0]);
      }
    }
    last_record = number;
    ++records;
  };

  auto flush = [&](bool sync) {
    ++issued;
    return sync ? env.reg_read(host, reg::kFlushSync + 4 * group, 0x21)
                : env.reg_write(host, reg::kFlushReq, (uint32_t(group) << 16) | tag_of(issued), 0x20);
  };
  auto write = [&](uint64_t offset) {
    env.host_write(host, 2, window_base(host, group) + offset, random_bytes(env.random, 256));
  };

  // flush 1 with a write, then 65536 more across the wrap
  write(0);
  flush(false);
  std::string result = record_wait(env, host, group, 1, "flush 1");
  if (!result.empty()) return result;
  const uint64_t run_last = issued + wrap;
  std::vector<std::pair<uint64_t, OpPtr>> syncs;
  env.on_cycle = [&] {
    while (issued < run_last && env.host[host]->outstanding() < 64) {
      const uint64_t next = issued + 1;
      const uint64_t seq = next & 0xFFFF;
      if (next % 4096 == 0 || seq >= 0xFFFE || seq <= 1) write((next % 64) * 256);
      const bool sync = seq == 0xFFFF || seq == 0x0001;
      OpPtr op = flush(sync);
      if (sync) syncs.push_back({issued, op});
    }
  };
  const bool ran = env.run_until([&] { return issued == run_last && env.host[host]->idle(); }, 400000);
  env.on_cycle = nullptr;
  if (!ran) return stuck(env, "flushes across the wrap did not finish, " + std::to_string(issued) + " given");
  if (!env.run_until([&] { return last_record >= run_last - 1; }, 5000))
    return env.error().empty() ? "records stopped at flush " + std::to_string(last_record) : env.error();
  if (!error.empty()) return error;
  if (!env.error().empty()) return env.error();
  for (const auto& entry : syncs) {
    const uint32_t expected = (1u << 16) | static_cast<uint32_t>(entry.first & 0xFFFF);
    if (Env::read_word(entry.second) != expected)
      return "FLUSH_SYNC " + std::to_string(entry.first) + " returned " +
             text("0x%08llx", Env::read_word(entry.second)) + ", expected " + text("0x%08llx", expected);
  }

  // one more record past the wrap, then GRP_SEQ
  write(0x4000);
  flush(false);
  result = record_wait(env, host, group, records + 1, "the first flush past the wrap");
  if (!result.empty()) return result;
  const uint32_t seq_value = env.reg_read_wait(host, group_seq);
  const uint32_t expected_seq = static_cast<uint32_t>(issued & 0xFFFF) * 0x10001u;
  if (seq_value != expected_seq && env.error().empty())
    return "GRP_SEQ reads " + text("0x%08llx", seq_value) + ", expected " + text("0x%08llx", expected_seq);
  run.figures.push_back(std::to_string(issued) + " flushes of one group in " + std::to_string(env.cycle()) +
                        " cycles, " + std::to_string(records) + " records, sequence ended at " +
                        std::to_string(issued & 0xFFFF));
  if (!error.empty()) return error;
  return finish(env);
}

std::string test_fifth_flush(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.002;
  env.start();
  map_windows(env, 0, 4);
  for (int host = 1; host < kHosts; ++host) map_windows(env, host, 4);
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;

  // W1 and W2 of group 1 held apart, W2 fails
  const uint64_t memory = window_xlat(0, 1);
  bool hold_first = true;
  bool hold_second = true;
  env.fabric->hold_b = [&](const MemWrite& write) {
    return (hold_first && write.addr == memory + 0x1000) || (hold_second && write.addr == memory + 0x2000);
  };
  env.fabric->fail_b = [memory](const MemWrite& write) { return write.addr == memory + 0x2000; };
  bool later_at_memory = false;
  env.on_mem_write = [&](const MemWrite& write) {
    if (write.addr == window_xlat(0, 2) + 0x5000) later_at_memory = true;
  };

  // four flushes pending (the third one empty), then the fifth and later requests of host 0
  const uint64_t base = window_base(0, 1);
  const uint32_t flush_group = 1u << 16;
  env.host_write(0, 1, base + 0x1000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, flush_group | 0xA1);
  env.host_write(0, 1, base + 0x2000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, flush_group | 0xA2);
  env.reg_write(0, reg::kFlushReq, flush_group | 0xA3);
  env.host_write(0, 1, base + 0x4000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, flush_group | 0xA4);
  OpPtr fifth = env.reg_write(0, reg::kFlushReq, flush_group | 0xA5);
  env.host_write(0, 2, window_base(0, 2) + 0x5000, random_bytes(env.random, 256));
  OpPtr later_register = env.reg_read(0, reg::kScratchpad, 0x42);
  OpPtr later_read = env.host_read(0, 3, window_base(0, 0) + 0x6000, 128);

  // the other hosts run their own traffic meanwhile
  std::vector<std::unique_ptr<RandomTraffic>> traffic;
  for (int host = 1; host < kHosts; ++host) traffic.push_back(std::make_unique<RandomTraffic>(env, host, 4, 150));
  env.on_cycle = [&] {
    for (auto& source : traffic) source->top_up();
  };
  if (!env.run_until([&] { return fifth->accepted; }, 2000)) return stuck(env, "fifth flush not accepted");
  auto others_done = [&] {
    for (int host = 1; host < kHosts; ++host) {
      if (!traffic[host - 1]->done() || !env.host[host]->idle()) return false;
    }
    return true;
  };
  if (!env.run_until(others_done, 60000)) return stuck(env, "other hosts stalled behind the fifth flush of host 0");
  env.on_cycle = nullptr;
  env.run(200);
  if (!env.error().empty()) return env.error();
  if (env.scoreboard.records(0, 1) != 0) return "a flush completed with the write of the oldest epoch held";
  if (later_at_memory) return "a write behind the fifth flush reached memory before the oldest flush completed";
  if (later_register->done || later_read->done)
    return "a request behind the fifth flush completed before the oldest flush";

  // flush 1 completes alone, then the rest in order: 2 fails, 3 to 5 see GRP_ERR
  hold_first = false;
  std::string result = record_wait(env, 0, 1, 1, "flush 1");
  if (!result.empty()) return result;
  if (!env.wait_op(later_register, 4000) || !env.wait_op(later_read, 4000)) return env.error();
  if (env.scoreboard.records(0, 1) != 1) return "a flush completed ahead of the failing write of flush 2";
  env.run(200);
  hold_second = false;
  result = record_wait(env, 0, 1, 5, "flushes 2 to 5");
  if (!result.empty()) return result;
  const uint32_t statuses[] = {1, 2, 2, 2, 2};
  for (uint32_t seq = 1; seq <= 5; ++seq) {
    if (env.scoreboard.record_status(0, 1, seq) != statuses[seq - 1])
      return "flush " + std::to_string(seq) + " reports status " +
             std::to_string(env.scoreboard.record_status(0, 1, seq)) + ", expected " +
             std::to_string(statuses[seq - 1]);
  }

  // cleared, the next flush succeeds
  env.reg_write(0, reg::kGroupBase + reg::kGroupStride + reg::kGroupErr, 1);
  env.host_write(0, 1, base + 0x7000, random_bytes(env.random, 256));
  env.reg_write(0, reg::kFlushReq, flush_group | 0xA6);
  result = record_wait(env, 0, 1, 6, "flush 6");
  if (!result.empty()) return result;
  if (env.scoreboard.record_status(0, 1, 6) != 1) return "flush 6 after the GRP_ERR clear reports error";
  env.on_mem_write = nullptr;
  return finish(env);
}

// windows and links

std::string test_window_disable_midburst(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.002;
  env.start();
  const int host = 2;
  const int window = 3;
  map_windows(env, host, 4);
  env.setup_group(host, 3, 0);
  if (!env.error().empty()) return env.error();
  const uint16_t block = reg::kApbHostBase + host * reg::kApbHostStride;
  const uint64_t base = window_base(host, window);
  const uint64_t memory = window_xlat(host, window);
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == memory + 0x1000; };
  env.fabric->r_latency_min = 20;
  env.fabric->r_latency_max = 40;

  // a read returning slowly and a write with slow W beats, both through the window
  env.host[host]->w_leads_aw = false;
  env.host[host]->w_gap = 0.95;
  env.host[host]->r_ready = 0.1;
  const std::vector<uint8_t> payload = random_bytes(env.random, 256);
  OpPtr read = env.host_read(host, 6, base + 0x3000, 256);
  OpPtr burst = env.host_write(host, 1, base + 0x1000, payload);
  if (!env.run_until(
          [&] {
            return burst->accepted && env.cycle() > burst->accept_cycle + 8 && burst->beats_sent >= 2 &&
                   read->beats_received >= 1;
          },
          4000))
    return stuck(env, "the two bursts did not start together");
  if (burst->beats_sent > burst->len || read->done) return "a burst ended before WIN_CLR_EN could meet it";
  const int beats_before = burst->beats_sent;
  const int read_beats_before = read->beats_received;
  env.apb_write(block + reg::kApbWinClrEn, 1u << window);
  const uint64_t cleared = env.cycle();
  if ((env.apb_read(block + reg::kApbWinEn) >> window) & 1) return "WIN_EN bit still set after WIN_CLR_EN";

  // both complete with the old translation, and the window stays busy until the held B
  env.host[host]->w_gap = 0.0;
  env.host[host]->r_ready = 1.0;
  if (!env.wait_op(burst) || !env.wait_op(read)) return env.error();
  if (burst->bresp != Resp::okay) return "write through the window in progress at WIN_CLR_EN got SLVERR";
  for (Resp resp : read->rresp) {
    if (resp != Resp::okay) return "read through the window in progress at WIN_CLR_EN got SLVERR";
  }
  for (int poll = 0; poll < 4; ++poll) {
    if (!((env.apb_read(block + reg::kApbWinBusy) >> window) & 1) && env.error().empty())
      return "WIN_BUSY clear while the write of the disabled window waits for its memory B";
  }

  // later accesses are refused as misses
  const uint32_t faults_before = env.reg_read_wait(host, reg::kFaultCount);
  OpPtr refused_write = env.host_write(host, 1, base + 0x1000, random_bytes(env.random, 64));
  OpPtr refused_read = env.host_read(host, 7, base + 0x3000, 64);
  if (!env.wait_op(refused_write) || !env.wait_op(refused_read)) return env.error();
  if (refused_write->bresp != Resp::slverr) return "write after WIN_CLR_EN was not refused";
  for (Resp resp : refused_read->rresp) {
    if (resp != Resp::slverr) return "read after WIN_CLR_EN was not refused";
  }
  if (env.reg_read_wait(host, reg::kFaultCount) != faults_before + 2 && env.error().empty())
    return "FAULT_COUNT did not count the two refused accesses";
  const uint32_t info = env.reg_read_wait(host, reg::kFaultHead + 8);
  if (((info >> 20) & 0xF) != 1 && env.error().empty())
    return "fault after WIN_CLR_EN has cause " + std::to_string((info >> 20) & 0xF);

  // release the B: WIN_BUSY drains
  holding = false;
  if (!env.run_until([&] { return env.scoreboard.host_write_b_cycle(host, burst->record) != 0; }, 5000))
    return env.error().empty() ? "the held write never got its memory B" : env.error();
  const uint64_t b_cycle = env.scoreboard.host_write_b_cycle(host, burst->record);
  uint32_t busy = 1u << window;
  for (int poll = 0; poll < 20 && ((busy >> window) & 1); ++poll) busy = env.apb_read(block + reg::kApbWinBusy);
  if ((busy >> window) & 1) return "WIN_BUSY never drained after the memory B";
  for (size_t byte = 0; byte < payload.size(); ++byte) {
    if (env.fabric->memory().read(memory + 0x1000 + byte) != payload[byte])
      return "write in progress at WIN_CLR_EN missing at its old translation, byte " + std::to_string(byte);
  }
  run.figures.push_back("WIN_CLR_EN at cycle " + std::to_string(cleared) + " after " + std::to_string(beats_before) +
                        " of 8 W beats and " + std::to_string(read_beats_before) + " of 8 R beats, memory B at cycle " +
                        std::to_string(b_cycle));

  // enabled again, the window works
  env.apb_write(block + reg::kApbWinSetEn, 1u << window);
  env.host_write(host, 1, base + 0x2000, random_bytes(env.random, 128));
  if (!env.wait_op(env.host_read(host, 7, base + 0x2000, 128))) return env.error();
  env.reg_write(host, reg::kFlushReq, (3u << 16) | 0x55);
  std::string result = record_wait(env, host, 3, 1, "the flush of group 3");
  if (!result.empty()) return result;
  if (env.scoreboard.last_record_status(host, 3) != 1) return "flush over the writes of the window reports error";
  return finish(env);
}

std::string test_link_down_each(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.snapshot_rate = 0.001;
  env.start();
  setup_hosts(env, 4, {0});
  if (!env.error().empty()) return env.error();
  env.scoreboard.persistent_errors_expected = true;
  PortCounts counts;
  count_ports(env, counts);

  // every host streams persistent writes to group 0, every fifth with a read of a line written long before
  std::array<uint64_t, kHosts> next{};
  std::array<bool, kHosts> active{};
  active.fill(true);
  env.on_cycle = [&] {
    for (int host = 0; host < kHosts; ++host) {
      while (active[host] && env.host[host]->outstanding() < 6) {
        const uint64_t step = next[host]++;
        const uint64_t offset = (step % 16 == 15) ? 0 : 0x40 * (step & 1);
        env.host_write(host, step % 4, window_base(host, 0) + (step % 64) * 256 + offset,
                       random_bytes(env.random, 200));
        if (step % 5 == 0) env.host_read(host, 6, window_base(host, 0) + ((step + 32) % 64) * 256, 64);
      }
    }
  };

  uint32_t tag = 0x100;
  for (int victim = 0; victim < kHosts; ++victim) {
    const std::string name = "host " + std::to_string(victim);
    env.run(300 + env.random.below(200));
    OpPtr cut;
    if (!env.run_until(
            [&] {
              cut = env.host[victim]->burst_in_progress();
              return cut && cut->accepted && cut->user != 0;
            },
            4000))
      return stuck(env, "no accepted burst of " + name + " in progress to cut");
    const size_t dropped_before = env.scoreboard.dropped_writes(victim, 0);

    // the link falls alone, the host stops, and the other hosts keep going
    env.set_link(victim, false);
    active[victim] = false;
    env.run(20);
    if (!env.run_until([&] { return env.host[victim]->idle(); }, 2000))
      return stuck(env, name + " not answered during its link-down");
    env.run(env.random.below(20));
    if (cut->bresp != Resp::slverr) return "the write of " + name + " cut by its link-down did not get SLVERR";

    // an access in the first cycle after the rise cycle
    env.set_link(victim, true);
    env.step();
    OpPtr first = env.reg_read(victim, reg::kHostInfo, 0x33);
    OpPtr first_write =
        env.host_write(victim, 7, window_base(victim, 1) + 0x100 * victim, random_bytes(env.random, 64));
    if (!env.wait_op(first, 2000) || !env.wait_op(first_write, 2000)) return env.error();
    if (first->rresp.empty() || first->rresp[0] != Resp::okay || Env::read_word(first) != static_cast<uint32_t>(victim))
      return "first register read of " + name + " after its link came back returned " +
             text("0x%08llx", Env::read_word(first));
    if (first_write->bresp != Resp::okay) return "first write of " + name + " after its link came back got SLVERR";

    // register file at reset values, windows kept
    if (env.reg_read_wait(victim, reg::kGroupBase + reg::kRecordLo) != 0 && env.error().empty())
      return "GRP_RECORD_LO of " + name + " survived the link-down";
    if (env.reg_read_wait(victim, reg::kMsixTable + 0xC) != 1 && env.error().empty())
      return "MSI-X vector 0 of " + name + " not masked after the link-down";
    if ((env.apb_read(reg::kApbHostBase + victim * reg::kApbHostStride + reg::kApbWinEn) & 0xF) != 0xF &&
        env.error().empty())
      return "windows of " + name + " lost their enables";

    // once the drops have retired, the new driver's first flush reports them and the next one succeeds
    if (!env.run_until([&] { return counts.writes[victim] == 0; }, 20000))
      return stuck(env, name + " memory writes did not drain");
    env.run(50);
    if (env.scoreboard.dropped_writes(victim, 0) == dropped_before)
      return "the cut write of " + name + " was not counted as dropped";
    env.setup_group(victim, 0, 0);
    env.reg_write(victim, reg::kGroupBase + reg::kGroupErr, 1);
    const uint64_t records = env.scoreboard.records(victim, 0);
    env.reg_write(victim, reg::kFlushReq, ++tag);
    std::string result =
        record_wait(env, victim, 0, records + 1, "the first flush of " + name + " after its link-down");
    if (!result.empty()) return result;
    if (env.scoreboard.last_record_status(victim, 0) != 2)
      return "first flush of " + name + " after its link-down reports success over a dropped write";
    active[victim] = true;
    env.run(200);
    env.reg_write(victim, reg::kFlushReq, ++tag);
    result = record_wait(env, victim, 0, records + 2, "the second flush of " + name + " after its link-down");
    if (!result.empty()) return result;
    if (env.scoreboard.last_record_status(victim, 0) != 1)
      return "second flush of " + name + " after its link-down reports error";
  }

  active.fill(false);
  if (!env.run_until([&] { return env.idle(); }, 30000)) return stuck(env, "traffic did not drain");
  env.on_cycle = nullptr;
  for (int host = 0; host < kHosts; ++host) env.reg_write(host, reg::kFlushReq, 0x7F);
  std::string result = finish(env);
  if (!result.empty()) return result;
  std::string dropped = "persistent writes dropped per host:";
  for (int host = 0; host < kHosts; ++host) dropped += " " + std::to_string(env.scoreboard.dropped_writes(host, 0));
  run.figures.push_back(dropped);
  return {};
}

// performance figures

std::string test_perf_reads_two(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.scoreboard.check_data = false;
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  if (!env.error().empty()) return env.error();
  std::vector<Stream> streams;
  for (int host = 0; host < 2; ++host) streams.emplace_back(env, host, Pattern::reads);
  env.on_cycle = [&] {
    for (Stream& source : streams) source.top_up();
  };
  const uint64_t cycles = 50000;
  env.run(5000);
  const uint64_t before = env.mem_r_beats;
  env.run(cycles);
  const double utilization = 100.0 * static_cast<double>(env.mem_r_beats - before) / static_cast<double>(cycles);
  env.on_cycle = nullptr;
  run.figures.push_back("memory R utilization with two hosts reading 256-byte bursts " + format("%.2f%%", utilization) +
                        " over " + std::to_string(cycles) + " cycles (no target)");
  if (!env.error().empty()) return env.error();
  env.finish();
  return env.error();
}

// back-to-back single-beat reads from the first active hosts on ids AXI IDs in turn, R beats per cycle of each
std::string small_read_rates(TestRun& run, int active, uint32_t ids, uint64_t cycles, std::array<double, kHosts>& rates,
                             double& memory_rate) {
  Env env(run.seed, run.argc, run.argv);
  // A short fixed memory latency keeps the host's 64 read slots from setting the rate, so the figure is that
  // of the read return path.
  env.fabric->r_latency_min = 20;
  env.fabric->r_latency_max = 20;
  env.start();
  for (int host = 0; host < active; ++host) map_windows(env, host, 1);
  if (!env.error().empty()) return env.error();

  // more requests queued than the host's read slots, so AR never waits on the test
  constexpr size_t kQueued = 80;
  std::array<std::vector<OpPtr>, kHosts> open;
  std::array<uint64_t, kHosts> next{};
  std::array<uint64_t, kHosts> beats{};
  uint64_t start = ~uint64_t{0};
  uint64_t end = ~uint64_t{0};
  env.on_cycle = [&] {
    for (int host = 0; host < active; ++host) {
      auto& reads = open[host];
      for (const OpPtr& read : reads) {
        if (read->done && read->done_cycle >= start && read->done_cycle < end) beats[host] += read->beats_received;
      }
      reads.erase(std::remove_if(reads.begin(), reads.end(), [](const OpPtr& read) { return read->done; }),
                  reads.end());
      while (env.host[host]->outstanding() < kQueued) {
        const uint64_t addr = window_base(host, 0) + (next[host] % 2048) * 32;
        reads.push_back(env.host_read(host, static_cast<uint32_t>(next[host] % ids), addr, 32, 2));
        ++next[host];
      }
    }
  };

  env.run(5000);
  start = env.cycle();
  end = start + cycles;
  const uint64_t memory_before = env.mem_r_beats;
  env.run(cycles);
  memory_rate = static_cast<double>(env.mem_r_beats - memory_before) / static_cast<double>(cycles);
  env.run(1);
  env.on_cycle = nullptr;
  for (int host = 0; host < active; ++host)
    rates[host] = static_cast<double>(beats[host]) / static_cast<double>(cycles);
  if (!env.error().empty()) return env.error();
  for (int host = 0; host < active; ++host) {
    if (beats[host] == 0) return "host " + std::to_string(host) + " returned no R beat in the measured cycles";
  }
  env.finish();
  return env.error();
}

std::string test_perf_small_reads(TestRun& run) {
  const uint64_t cycles = 20000;
  std::string failure;
  const std::array<std::pair<int, uint32_t>, 3> configs = {{{1, 4}, {kHosts, 4}, {1, 1}}};
  for (const auto& [active, ids] : configs) {
    std::array<double, kHosts> rates{};
    double memory_rate = 0.0;
    const std::string result = small_read_rates(run, active, ids, cycles, rates, memory_rate);
    std::string figure = "host R beats per cycle with " + std::to_string(active) +
                         (active == 1 ? " host" : " hosts") + " reading 32 bytes back-to-back on " +
                         std::to_string(ids) + (ids == 1 ? " ID:" : " IDs:");
    double total = 0.0;
    for (int host = 0; host < active; ++host) {
      figure += " host" + std::to_string(host) + " " + format("%.3f", rates[host]);
      total += rates[host];
    }
    if (active > 1) figure += ", sum " + format("%.3f", total);
    figure += ", memory R beats per cycle " + format("%.3f", memory_rate);
    run.figures.push_back(figure + " over " + std::to_string(cycles) + " cycles (no target)");
    if (!result.empty() && failure.empty()) failure = std::to_string(active) + " active: " + result;
  }
  return failure;
}

std::string test_perf_read_held(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  setup_hosts(env, 1, {});
  if (!env.error().empty()) return env.error();
  ReadOrder order(env);
  uint64_t reads = 0;
  uint64_t held = 0;
  uint64_t held_overlap = 0;
  uint64_t overlap = 0;
  uint64_t delayed = 0;
  bool measuring = false;
  order.on_issued = [&](const ReadOrder::Read& read) {
    if (!measuring) return;
    ++reads;
    if (read.overlap) ++overlap;
    if (read.delayed) ++delayed;
    if (read.held) ++held;
    if (read.held && read.overlap) ++held_overlap;
  };

  // per host: 128-byte writes and 64-byte reads on 32 blocks of 256 bytes. A block is written only while no read
  // of it is in flight, as the scoreboard expects.
  constexpr int kBlocks = 32;
  std::array<uint64_t, kHosts> next_write{};
  std::array<std::vector<std::pair<OpPtr, uint64_t>>, kHosts> open_reads;
  env.on_cycle = [&] {
    for (int host = 0; host < kHosts; ++host) {
      auto& open = open_reads[host];
      open.erase(std::remove_if(open.begin(), open.end(), [](const auto& entry) { return entry.first->done; }),
                 open.end());
      if (env.host[host]->outstanding() >= 16 || !env.random.chance(0.125)) continue;
      const uint64_t block = env.random.below(kBlocks);
      const bool covered =
          std::any_of(open.begin(), open.end(), [block](const auto& entry) { return entry.second == block; });
      if (env.random.chance(0.5) && !covered) {
        env.host_write(host, next_write[host]++ % 4, window_base(host, 0) + block * 256 + 128 * env.random.below(2),
                       random_bytes(env.random, 128));
      } else {
        OpPtr read = env.host_read(host, 4 + env.random.below(4),
                                   window_base(host, 0) + block * 256 + 64 * env.random.below(4), 64);
        open.push_back({read, block});
      }
    }
  };
  const uint64_t cycles = 20000;
  env.run(3000);
  const uint64_t w_before = env.mem_w_beats;
  measuring = true;
  env.run(cycles);
  measuring = false;
  const double w_load = 100.0 * static_cast<double>(env.mem_w_beats - w_before) / static_cast<double>(cycles);
  env.on_cycle = nullptr;
  if (!order_error(env, order).empty()) return order_error(env, order);
  auto percent = [reads](uint64_t count) {
    return format("%.2f%%", reads ? 100.0 * static_cast<double>(count) / static_cast<double>(reads) : 0.0);
  };
  run.figures.push_back("reads held " + percent(held) + " (" + std::to_string(held) + " of " + std::to_string(reads) +
                        "), " + percent(held_overlap) + " behind an overlapping write; " + percent(overlap) +
                        " had an overlapping write in flight, " + percent(delayed) +
                        " left more than 16 cycles after acceptance; memory W load " + format("%.1f%%", w_load) +
                        " (no target)");
  if (reads == 0) return "no read was measured";
  std::string result = finish(env);
  if (!result.empty()) return result;
  return order.error;
}

}  // namespace

const std::vector<TestEntry>& limit_tests() {
  static const std::vector<TestEntry> tests = {
      {"trackers_at_limits", test_trackers_at_limits},
      {"held_reads_full", test_held_reads_full},
      {"counters_max", test_counters_max},
      {"sequence_wrap", test_sequence_wrap},
      {"window_disable_midburst", test_window_disable_midburst},
      {"fifth_flush", test_fifth_flush},
      {"link_down_each", test_link_down_each},
      {"perf_reads_two", test_perf_reads_two},
      {"perf_read_held", test_perf_read_held},
      {"perf_small_reads", test_perf_small_reads},
  };
  return tests;
}

}  // namespace gdv
