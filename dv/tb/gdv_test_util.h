#pragma once

#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "gdv_env.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

inline constexpr int kWindowSizeLog2 = 20;
inline constexpr uint64_t kClockPeriodPs = 1876;

inline std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

inline std::vector<uint8_t> random_bytes(Random& random, size_t count) {
  std::vector<uint8_t> bytes(count);
  for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(random.next());
  return bytes;
}

// window w of every host: persistent for groups 0-3 (windows 0-3), then plain windows
inline void map_windows(Env& env, int host, int count) {
  for (int window = 0; window < count; ++window) {
    WindowSetup setup;
    setup.base = window_base(host, window);
    setup.size_log2 = kWindowSizeLog2;
    setup.xlat = window_xlat(host, window);
    setup.persistent = window < 4;
    setup.group = window % 4;
    env.map_window(host, window, setup);
  }
}

// outbound window (host, window) from firmware space onto host memory, enabled
inline void map_outbound(Env& env, int host, int window, uint64_t firmware_base, uint32_t size_log2,
                         uint64_t host_base) {
  env.apb_write(GDV_AREG_OUT_BASE_LO(host, window), static_cast<uint32_t>(firmware_base));
  env.apb_write(GDV_AREG_OUT_BASE_HI(host, window), static_cast<uint32_t>(firmware_base >> 32));
  env.apb_write(GDV_AREG_OUT_SIZE(host, window), size_log2);
  env.apb_write(GDV_AREG_OUT_XLAT_LO(host, window), static_cast<uint32_t>(host_base));
  env.apb_write(GDV_AREG_OUT_XLAT_HI(host, window), static_cast<uint32_t>(host_base >> 32));
  env.apb_write(GDV_AREG_OUT_SET_EN(host), 1u << window);
}

inline std::string stuck(Env& env, const std::string& what) {
  if (!env.error().empty()) return env.error();
  std::string text = what + ":";
  for (int host = 0; host < kHosts; ++host) {
    if (!env.host[host]->idle()) text += " host " + std::to_string(host) + " " + env.host[host]->describe() + ";";
  }
  return text;
}

inline std::string finish(Env& env) {
  if (!env.error().empty()) return env.error();
  env.finish();
  return env.error();
}

// host traffic mixing writes, reads and flushes of random size and alignment
class RandomTraffic {
 public:
  RandomTraffic(Env& env, int host, int windows, uint64_t operations)
      : env_(env), host_(host), windows_(windows), remaining_(operations) {}

  int flush_percent = 3;
  int sync_percent = 1;
  int read_percent = 25;
  int fault_percent = 0;
  int clear_percent = 0;
  size_t queue_depth = 6;

  bool done() const { return remaining_ == 0; }

  void top_up() {
    reap_reads();
    while (remaining_ > 0 && queued() < queue_depth) {
      issue();
      --remaining_;
    }
  }

 private:
  size_t queued() const { return env_.host[host_]->outstanding(); }

  void reap_reads() {
    for (auto read = reads_.begin(); read != reads_.end();) {
      if (read->first->done) {
        read = reads_.erase(read);
      } else {
        ++read;
      }
    }
  }

  bool locked(uint64_t first, uint64_t last) const {
    for (const auto& read : reads_) {
      if (first <= read.second.second && read.second.first <= last) return true;
    }
    return false;
  }

  void issue() {
    Random& random = env_.random;
    const uint32_t id = static_cast<uint32_t>(random.below(8));
    const int roll = static_cast<int>(random.below(100));

    if (roll < flush_percent) {
      const uint32_t group = static_cast<uint32_t>(random.below(4));
      env_.reg_write(host_, reg::kFlushReq, (group << 16) | static_cast<uint32_t>(random.below(0x10000)), id);
      return;
    }
    if (roll < flush_percent + sync_percent) {
      env_.reg_read(host_, reg::kFlushSync + 4 * static_cast<uint32_t>(random.below(4)), id);
      return;
    }
    if (roll >= 100 - clear_percent) {
      env_.reg_write(host_, reg::kGroupBase + reg::kGroupStride * static_cast<uint32_t>(random.below(4)) + reg::kGroupErr,
                     1, id);
      return;
    }
    if (roll < flush_percent + sync_percent + fault_percent) {
      // an address no window covers
      env_.host_write(host_, id, window_base(host_, 15) + 0x800000ull + 32 * random.below(64),
                      random_bytes(random, 32), 2);
      return;
    }

    // placement: within one 4 KiB page and at most 256 bytes of lanes
    const int window = static_cast<int>(random.below(windows_));
    const uint64_t page = random.below(16);
    const uint64_t offset = random.below(4096);
    const uint64_t room = std::min<uint64_t>(4096 - offset, 256 - (offset & 31));
    const uint64_t length = 1 + random.below(random.chance(0.5) ? room : std::min<uint64_t>(room, 64));
    const uint64_t addr = window_base(host_, window) + (page << 12) + offset;
    const uint64_t mem_first = window_xlat(host_, window) + (page << 12) + (offset & ~uint64_t{31});
    const uint64_t mem_last = window_xlat(host_, window) + (page << 12) + ((offset + length - 1) | 31);

    if (roll < flush_percent + sync_percent + fault_percent + read_percent) {
      OpPtr op = env_.host_read(host_, id, addr, static_cast<int>(length), 2);
      reads_.push_back({op, {mem_first, mem_last}});
      return;
    }
    if (locked(mem_first, mem_last)) {
      OpPtr op = env_.host_read(host_, id, addr, static_cast<int>(length), 2);
      reads_.push_back({op, {mem_first, mem_last}});
      return;
    }
    env_.host_write(host_, id, addr, random_bytes(random, length), 2);
  }

  Env& env_;
  int host_;
  int windows_;
  uint64_t remaining_;
  std::vector<std::pair<OpPtr, std::pair<uint64_t, uint64_t>>> reads_;
};

enum class Pattern { aligned_writes, unaligned_writes, reads };

// back-to-back 256-byte requests through window 0
class Stream {
 public:
  Stream(Env& env, int host, Pattern pattern) : env_(env), host_(host), pattern_(pattern) {}

  void top_up() {
    // reads are not posted, so keep enough of them in flight to cover the memory latency
    const size_t depth = pattern_ == Pattern::reads ? 48 : 8;
    while (env_.host[host_]->outstanding() < depth) {
      const uint64_t addr = window_base(host_, 0) + (next_ % 256) * 256;
      const uint32_t id = static_cast<uint32_t>(next_ % 4);
      if (pattern_ == Pattern::reads) {
        env_.host_read(host_, id, addr, 256, 2);
      } else {
        env_.host_write(host_, id, pattern_ == Pattern::aligned_writes ? addr : addr + 0xC0, payload_, 2);
      }
      ++next_;
    }
  }

 private:
  Env& env_;
  int host_;
  Pattern pattern_;
  uint64_t next_ = 0;
  std::vector<uint8_t> payload_ = std::vector<uint8_t>(256, 0xA5);
};

inline int host_of_memory(uint64_t addr) { return static_cast<int>(addr >> 40) - 1; }

inline void set_weights(Env& env, const std::array<uint32_t, kHosts>& weights) {
  for (int host = 0; host < kHosts; ++host) env.apb_write(reg::kApbDrrWeight + 4 * host, weights[host]);
}

}  // namespace gdv
