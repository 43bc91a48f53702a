#include "gdv_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

std::string hex_text(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

constexpr size_t kReadSlots = 64;
constexpr size_t kPassingReads = 4 * kReadSlots;

// single-beat reads of lines 1 to 8 of a page, at most RD_SLOTS - 1 in flight, so that together with the waiting read
// host 0 never exceeds its slots
std::string read_past(Env& env, const OpPtr& waiting, uint64_t page, const std::string& what) {
  std::vector<OpPtr> reads;
  auto top_up = [&] {
    size_t in_flight = 0;
    for (const OpPtr& read : reads) in_flight += read->done ? 0 : 1;
    while (reads.size() < kPassingReads && in_flight < kReadSlots - 1) {
      const uint64_t index = reads.size();
      const uint64_t addr = page + 0x40 * (1 + index % 8) + 0x20 * ((index / 8) % 2);
      reads.push_back(env.host_read(0, static_cast<uint32_t>(index % 8), addr, 32));
      ++in_flight;
    }
  };
  auto all_done = [&] {
    return reads.size() == kPassingReads &&
           std::all_of(reads.begin(), reads.end(), [](const OpPtr& read) { return read->done; });
  };
  top_up();
  env.on_cycle = top_up;
  const bool drained = env.run_until(all_done, 20000);
  env.on_cycle = nullptr;
  if (!env.error().empty()) return env.error();

  if (!drained) {
    size_t returned = 0;
    size_t unanswered = 0;
    const AxiOp* refused = nullptr;
    size_t refused_index = 0;
    for (size_t index = 0; index < reads.size(); ++index) {
      if (reads[index]->done) {
        ++returned;
      } else if (reads[index]->accepted) {
        ++unanswered;
      } else if (!refused) {
        refused = reads[index].get();
        refused_index = index;
      }
    }
    std::string text = "behind " + what + ": " + std::to_string(returned) + " of " + std::to_string(kPassingReads) +
                       " reads returned, " + std::to_string(unanswered) + " accepted and unanswered";
    if (refused) {
      text += ", read " + std::to_string(refused_index) + " (id " + std::to_string(refused->id) + ", offset " +
              hex_text(static_cast<uint32_t>(refused->addr & 0xFFFFF)) +
              ") still not accepted after 20000 cycles, with ARREADY low at " + std::to_string(unanswered + 1) +
              " reads outstanding of " + std::to_string(kReadSlots) + " slots";
    }
    return text;
  }
  if (waiting->done) return what + " returned before its write's memory B was released";
  for (const OpPtr& read : reads) {
    if (read->rresp.empty() || read->rresp[0] != Resp::okay)
      return "a read behind " + what + " got an error response";
  }
  return {};
}

// every field of every outbound window written with random bits and read back
std::string test_out_window_readback(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();

  for (uint32_t host = 0; host < GDV_NUM_HOSTS; ++host) {
    for (uint32_t window = 0; window < GDV_NUM_OUT_WINDOWS; ++window) {
      const uint32_t base_lo = static_cast<uint32_t>(env.random.next()) | 0xFFFu;
      const uint32_t base_hi = static_cast<uint32_t>(env.random.next());
      const uint32_t size = static_cast<uint32_t>(env.random.range(GDV_OUT_SIZE_MIN, GDV_OUT_SIZE_MAX));
      const uint32_t xlat_lo = static_cast<uint32_t>(env.random.next()) | 0xFFFu;
      const uint32_t xlat_hi = static_cast<uint32_t>(env.random.next());
      const std::vector<std::pair<uint16_t, uint32_t>> fields = {
          {GDV_AREG_OUT_BASE_LO(host, window), base_lo},
          {GDV_AREG_OUT_BASE_HI(host, window), base_hi},
          {GDV_AREG_OUT_SIZE(host, window), size},
          {GDV_AREG_OUT_XLAT_LO(host, window), xlat_lo},
          {GDV_AREG_OUT_XLAT_HI(host, window), xlat_hi},
      };
      const std::vector<uint32_t> expected = {
          base_lo & GDV_OUT_BASE_LO_MASK, base_hi & GDV_OUT_BASE_HI_MASK, size, xlat_lo & GDV_OUT_XLAT_LO_MASK, xlat_hi,
      };
      for (const auto& field : fields) env.apb_write(field.first, field.second);
      for (size_t index = 0; index < fields.size(); ++index) {
        const uint32_t value = env.apb_read(fields[index].first);
        if (!env.error().empty()) return env.error();
        if (value != expected[index]) {
          return "APB " + hex_text(fields[index].first) + " reads " + hex_text(value) + ", expected " +
                 hex_text(expected[index]);
        }
      }
    }
  }
  return finish(env);
}

// reads whose data has arrived, both segments of each, are cut by a link-down before the host takes them
std::string test_link_down_arrived_reads(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 1;
  map_windows(env, host, 1);
  if (!env.error().empty()) return env.error();

  // R held, so the reads pile up in the bridge with their data in
  env.host[host]->r_ready = 0.0;
  for (uint32_t index = 0; index < 12; ++index) {
    env.host_read(host, index % 8, window_base(host, 0) + 0x1000 * index + 0xE0, 64);
  }
  env.run(3000);
  if (!env.error().empty()) return env.error();

  env.set_link(host, false);
  env.run(60);
  env.set_link(host, true);
  env.run(2);
  env.host[host]->r_ready = 1.0;
  if (!env.run_until([&] { return env.idle(); }, 20000))
    return stuck(env, "ports did not drain after the link came back");

  // every segment has been discarded, so the window is no longer busy
  const uint16_t busy = reg::kApbHostBase + host * reg::kApbHostStride + reg::kApbWinBusy;
  uint32_t bits = 1;
  for (int poll = 0; poll < 50 && (bits & 1); ++poll) bits = env.apb_read(busy);
  if (!env.error().empty()) return env.error();
  if (bits & 1) return "WIN_BUSY of window 0 still set after the link-down discarded its reads";

  // the read trackers are all back
  std::vector<OpPtr> reads;
  for (uint32_t index = 0; index < 160; ++index) {
    reads.push_back(env.host_read(host, index % 8, window_base(host, 0) + 0x100 * index + 0xE0, 64));
  }
  for (const OpPtr& read : reads) {
    if (!env.wait_op(read)) return env.error();
  }
  return finish(env);
}

// a doorbell message waiting on a stalled outbound master goes ahead of queued firmware writes
std::string test_message_over_firmware(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  const int window = 3;
  const uint64_t firmware_base = 0x00B000000000ull;
  const uint64_t host_base = 0x0000006600000000ull;
  map_outbound(env, host, window, firmware_base, 20, host_base);

  // doorbell vector unmasked, every peer bit unmasked
  env.reg_write(host, GDV_HREG_MSIX_ADDR_LO(4), static_cast<uint32_t>(msix_address(host, 4)));
  env.reg_write(host, GDV_HREG_MSIX_ADDR_HI(4), static_cast<uint32_t>(msix_address(host, 4) >> 32));
  env.reg_write(host, GDV_HREG_MSIX_DATA(4), msix_data(host, 4));
  env.reg_write(host, GDV_HREG_MSIX_CTRL(4), 0);
  if (!env.wait_op(env.reg_write(host, GDV_HREG_DB_MASK_CLR, 0xFFFFFFFFu))) return env.error();
  if (!env.error().empty()) return env.error();

  std::vector<std::pair<uint64_t, uint32_t>> landed;
  auto previous = env.host_memory[host]->on_write;
  env.host_memory[host]->on_write = [&landed, previous](const LandedWrite& write) {
    previous(write);
    landed.push_back({write.aw_cycle, write.id});
  };

  // the hold ends one cycle later in each round, to vary its phase against the message request
  for (int round = 0; round < 4; ++round) {
    env.host_memory[host]->aw_ready = 0.0;
    landed.clear();
    std::vector<OpPtr> writes;
    for (uint32_t index = 0; index < 4; ++index) {
      const uint32_t id = 0x10 + 4 * round + index;
      const uint64_t offset = 0x1000 * (4 * round + index);
      const std::vector<uint8_t> payload = random_bytes(env.random, 64);
      std::vector<std::pair<uint64_t, uint8_t>> bytes;
      for (size_t byte = 0; byte < payload.size(); ++byte) bytes.emplace_back(host_base + offset + byte, payload[byte]);
      env.scoreboard.expect_outbound(host, id, bytes);
      writes.push_back(make_write(id, firmware_base + offset, payload, 0));
      env.firmware->submit(writes.back());
    }
    env.run(40);
    const uint64_t before = env.scoreboard.messages(host, 4);
    env.reg_write(0, GDV_HREG_DB_SET(host), 1u << round);
    env.run(60 + round);
    env.host_memory[host]->aw_ready = 1.0;

    for (const OpPtr& write : writes) {
      if (!env.wait_op(write, 5000)) return env.error();
    }
    if (!env.run_until([&] { return env.scoreboard.messages(host, 4) > before; }, 2000))
      return env.error().empty() ? "no doorbell message on host 2" : env.error();
    env.run(20);
    std::sort(landed.begin(), landed.end());
    const auto message = std::find_if(landed.begin(), landed.end(),
                                      [](const auto& entry) { return entry.second == GDV_HOUT_ID_MESSAGE; });
    if (message == landed.end()) return "the doorbell message did not land on host 2";
    const auto ahead = std::count_if(landed.begin(), message, [](const auto& entry) { return entry.second < 0x100; });
    if (ahead > 1) {
      return "round " + std::to_string(round) + ": " + std::to_string(ahead) +
             " firmware writes went out ahead of the waiting message, at most the stalled one may";
    }
    env.reg_write(host, GDV_HREG_DB_CLR, 0xFFFFFFFFu);
  }
  env.host_memory[host]->on_write = previous;
  return finish(env);
}

// firmware writes to every host in turn, with W beats trailing their AW
std::string test_outbound_interleave(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const uint64_t firmware_base = 0x00C000000000ull;
  const uint64_t host_base = 0x0000005500000000ull;
  for (int host = 0; host < kHosts; ++host) {
    map_outbound(env, host, 0, firmware_base + (uint64_t(host) << 24), 24, host_base);
  }
  if (!env.error().empty()) return env.error();

  env.firmware->w_leads_aw = false;
  env.firmware->w_gap = 0.5;
  std::vector<OpPtr> writes;
  std::vector<std::vector<uint8_t>> payloads;
  for (uint32_t index = 0; index < 24; ++index) {
    const int host = static_cast<int>(index % kHosts);
    const uint64_t offset = 0x1000 * index + 0x20 * env.random.below(4);
    const std::vector<uint8_t> payload = random_bytes(env.random, 32 * env.random.range(1, 4));
    std::vector<std::pair<uint64_t, uint8_t>> bytes;
    for (size_t byte = 0; byte < payload.size(); ++byte) bytes.emplace_back(host_base + offset + byte, payload[byte]);
    const uint32_t id = 0x20 + index;
    env.scoreboard.expect_outbound(host, id, bytes);
    writes.push_back(make_write(id, firmware_base + (uint64_t(host) << 24) + offset, payload, 0));
    payloads.push_back(payload);
    env.firmware->submit(writes.back());
  }
  for (const OpPtr& write : writes) {
    if (!env.wait_op(write, 5000)) return env.error();
    if (write->bresp != Resp::okay) return "firmware write id " + hex_text(write->id) + " got an error response";
  }

  // the same bytes read back through the windows
  for (size_t index = 0; index < writes.size(); ++index) {
    OpPtr read = make_read(0x60 + index % 8, writes[index]->addr, static_cast<int>(payloads[index].size()), 0);
    env.firmware->submit(read);
    if (!env.wait_op(read, 5000)) return env.error();
    for (size_t byte = 0; byte < payloads[index].size(); ++byte) {
      if (read->rresp[byte / 32] != Resp::okay || read->rdata[byte] != payloads[index][byte])
        return "firmware read back of write id " + hex_text(writes[index]->id) + " differs at byte " +
               std::to_string(byte);
    }
  }
  return finish(env);
}

// bursts of several lengths and start beats cut by a link-down after their first beat
std::string test_link_cut_bursts(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 3;
  const int window = 4;
  map_windows(env, host, window + 1);
  if (!env.error().empty()) return env.error();

  env.host[host]->w_leads_aw = false;
  const std::vector<std::pair<uint64_t, size_t>> bursts = {{0x000, 256}, {0x020, 224}, {0x040, 160}, {0x0A0, 96}};
  for (size_t index = 0; index < bursts.size(); ++index) {
    env.host[host]->w_gap = 0.9;
    const uint64_t addr = window_base(host, window) + 0x1000 * index + bursts[index].first;
    OpPtr cut = env.host_write(host, 2, addr, random_bytes(env.random, bursts[index].second));
    if (!env.run_until([&] { return cut->accepted && cut->beats_sent >= 1; }, 2000))
      return stuck(env, "burst " + std::to_string(index) + " did not start");
    env.set_link(host, false);
    env.run(20);
    env.set_link(host, true);
    env.run(2);
    env.host[host]->w_gap = 0.0;
    if (!env.wait_op(cut)) return env.error();
    if (cut->bresp != Resp::slverr)
      return "the write cut at offset " + hex_text(static_cast<uint32_t>(addr & 0xFFF)) + " got OKAY";
    if (!env.run_until([&] { return env.idle(); }, 5000))
      return stuck(env, "ports did not drain after the link came back");
  }

  // every drop has finished, so the window is no longer busy
  const uint16_t busy = reg::kApbHostBase + host * reg::kApbHostStride + reg::kApbWinBusy;
  uint32_t bits = 1u << window;
  for (int poll = 0; poll < 20 && ((bits >> window) & 1); ++poll) bits = env.apb_read(busy);
  if (!env.error().empty()) return env.error();
  if ((bits >> window) & 1) return "WIN_BUSY of window 4 still set after the cut writes were dropped";

  // the same places written in full afterwards
  for (size_t index = 0; index < bursts.size(); ++index) {
    const uint64_t addr = window_base(host, window) + 0x1000 * index + bursts[index].first;
    env.host_write(host, 2, addr, random_bytes(env.random, bursts[index].second));
  }
  return finish(env);
}

// reads of other IDs pass a held FLUSH_SYNC and then a held read, more than RD_SLOTS of them in all
std::string test_read_slots_behind_sync(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  map_windows(env, 0, 5);
  if (!env.error().empty()) return env.error();
  const uint64_t plain = window_base(0, 4);
  const uint64_t sync_page = plain;
  const uint64_t held_page = plain + 0x1000;

  // lines the passing reads use, written and retired first
  for (const uint64_t page : {sync_page, held_page}) {
    env.host_write(0, 2, page, random_bytes(env.random, 256));
    env.host_write(0, 2, page + 0x100, random_bytes(env.random, 256));
    env.host_write(0, 2, page + 0x200, random_bytes(env.random, 64));
  }
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "the first writes did not drain");

  bool hold_persistent = true;
  bool hold_line = false;
  env.fabric->hold_b = [&](const MemWrite& write) {
    return (hold_persistent && write.addr == window_xlat(0, 0)) ||
           (hold_line && write.addr == window_xlat(0, 4) + 0x1000);
  };

  // FLUSH_SYNC of group 0 waiting for a persistent write
  env.host_write(0, 1, window_base(0, 0), random_bytes(env.random, 64));
  OpPtr sync = env.reg_read(0, reg::kFlushSync, 9);
  if (!env.run_until([&] { return sync->accepted; }, 2000)) return stuck(env, "FLUSH_SYNC not accepted");
  env.run(50);
  std::string result = read_past(env, sync, sync_page, "the held FLUSH_SYNC");
  if (!result.empty()) return result;

  hold_persistent = false;
  if (!env.wait_op(sync)) return env.error();
  if (sync->rresp.empty() || sync->rresp[0] != Resp::okay) return "FLUSH_SYNC got an error response";
  if (Env::read_word(sync) != 0x00010001u)
    return "FLUSH_SYNC returned " + hex_text(Env::read_word(sync)) + ", expected sequence 1 with success";

  // read held behind a write to its line
  const std::vector<uint8_t> payload = random_bytes(env.random, 64);
  hold_line = true;
  env.host_write(0, 3, held_page, payload);
  OpPtr held = env.host_read(0, 9, held_page, 32);
  if (!env.run_until([&] { return held->accepted; }, 2000)) return stuck(env, "the held read was not accepted");
  env.run(50);
  result = read_past(env, held, held_page, "the held read");
  if (!result.empty()) return result;

  hold_line = false;
  if (!env.wait_op(held)) return env.error();
  for (size_t byte = 0; byte < 32; ++byte) {
    if (held->rresp.empty() || held->rresp[0] != Resp::okay || held->rdata[byte] != payload[byte])
      return "the held read differs from the write ahead of it at byte " + std::to_string(byte);
  }
  return finish(env);
}

// single-beat memory, register and FLUSH_SYNC reads of host 0 on shared IDs. Each read is checked against what it
// alone can return, so an R beat given to the wrong read of its ID fails.
std::string test_reads_mixed_small(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 0;
  map_windows(env, host, kGroups);
  for (int spad = 0; spad < 16; ++spad) env.apb_write(reg::kApbScratchpad + 4 * spad, 0x5A000000u | spad);
  if (!env.error().empty()) return env.error();

  struct Expected {
    OpPtr op;
    bool memory = false;
    uint64_t mem_addr = 0;
    uint32_t word = 0;
    uint32_t mask = ~0u;
  };
  std::vector<Expected> open;
  std::array<uint32_t, kGroups> syncs{};
  std::array<uint64_t, 3> counts{};
  uint64_t remaining = 8000;
  std::string error;

  auto check = [&](const Expected& read) {
    const AxiOp& op = *read.op;
    const std::string what = "read id " + std::to_string(op.id) + " of " + hex_text(static_cast<uint32_t>(op.addr));
    if (op.rresp.size() != 1 || op.rresp[0] != Resp::okay || op.rdata.size() != 32)
      return what + " did not end in one OKAY beat";
    if (read.memory) {
      for (int byte = 0; byte < 32; ++byte) {
        if (op.rdata[byte] != fabric_initial_byte(read.mem_addr + byte))
          return what + " byte " + std::to_string(byte) + " does not hold memory " +
                 hex_text(static_cast<uint32_t>(read.mem_addr + byte));
      }
      return std::string();
    }
    const uint32_t value = Env::read_word(read.op);
    if ((value & read.mask) != read.word)
      return what + " returned " + hex_text(value) + ", expected " + hex_text(read.word);
    return std::string();
  };

  env.on_cycle = [&] {
    for (const Expected& read : open) {
      if (read.op->done && error.empty()) error = check(read);
    }
    open.erase(std::remove_if(open.begin(), open.end(), [](const Expected& read) { return read.op->done; }),
               open.end());

    while (remaining > 0 && env.host[host]->outstanding() < 80) {
      --remaining;
      const uint32_t id = static_cast<uint32_t>(env.random.below(8));
      const int window = static_cast<int>(env.random.below(kGroups));
      const int roll = static_cast<int>(env.random.below(100));
      Expected read;
      if (roll < 4) {
        const uint64_t offset = 0x80000 + 256 * env.random.below(0x800);
        env.host_write(host, id, window_base(host, window) + offset, random_bytes(env.random, 256));
        continue;
      }
      if (roll < 14) {
        read.op = env.reg_read(host, reg::kFlushSync + 4 * window, id);
        read.word = (1u << 16) | (++syncs[window] & 0xFFFF);
        ++counts[2];
      } else if (roll < 30) {
        const int kind = static_cast<int>(env.random.below(3));
        const uint32_t spad = static_cast<uint32_t>(env.random.below(16));
        const uint32_t offset = kind == 0 ? reg::kId : kind == 1 ? reg::kHostInfo : reg::kScratchpad + 4 * spad;
        read.op = env.reg_read(host, offset, id);
        read.word = kind == 0 ? reg::kBlockId : kind == 1 ? static_cast<uint32_t>(host) : 0x5A000000u | spad;
        read.mask = kind == 1 ? 3u : ~0u;
        ++counts[1];
      } else {
        const uint64_t offset = 32 * env.random.below(0x4000);
        read.op = env.host_read(host, id, window_base(host, window) + offset, 32, 2);
        read.memory = true;
        read.mem_addr = window_xlat(host, window) + offset;
        ++counts[0];
      }
      open.push_back(read);
    }
  };

  const bool drained =
      env.run_until([&] { return !error.empty() || (remaining == 0 && env.host[host]->idle()); }, 400000);
  env.on_cycle = nullptr;
  if (!error.empty()) return error;
  if (!drained) return stuck(env, "mixed reads did not drain");
  if (!env.error().empty()) return env.error();
  if (counts[0] == 0 || counts[1] == 0 || counts[2] == 0) return "a kind of read was never issued";
  return finish(env);
}

}  // namespace

const std::vector<TestEntry>& directed_tests() {
  static const std::vector<TestEntry> tests = {
      {"out_window_readback", test_out_window_readback},
      {"link_down_arrived_reads", test_link_down_arrived_reads},
      {"message_over_firmware", test_message_over_firmware},
      {"outbound_interleave", test_outbound_interleave},
      {"link_cut_bursts", test_link_cut_bursts},
      {"read_slots_behind_sync", test_read_slots_behind_sync},
      {"reads_mixed_small", test_reads_mixed_small},
  };
  return tests;
}

}  // namespace gdv
