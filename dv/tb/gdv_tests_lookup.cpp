#include "gdv_tests.h"

#include <algorithm>
#include <cstdio>

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

constexpr int kPlainWindow = 4;
constexpr int kBlockers = 4;

std::string hex_text(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint32_t group_register(int group, uint32_t field) { return reg::kGroupBase + reg::kGroupStride * group + field; }

uint16_t host_apb(int host, uint16_t offset) {
  return static_cast<uint16_t>(reg::kApbHostBase + host * reg::kApbHostStride + offset);
}

uint16_t window_apb(int host, int window, uint16_t field) {
  return host_apb(host, static_cast<uint16_t>(window * reg::kApbWinStride + field));
}

bool all_slverr(const OpPtr& op) {
  if (op->write) return op->bresp == Resp::slverr;
  return !op->rresp.empty() &&
         std::all_of(op->rresp.begin(), op->rresp.end(), [](Resp resp) { return resp == Resp::slverr; }) &&
         std::all_of(op->rdata.begin(), op->rdata.end(), [](uint8_t byte) { return byte == 0; });
}

std::string describe(const OpPtr& op) {
  return std::string(op->write ? "write to " : "read of ") + hex_text(op->addr) + " id " + hex_text(op->id);
}

// step until the cycle about to be driven is the given one
bool step_to(Env& env, uint64_t cycle) {
  while (env.cycle() < cycle && env.error().empty()) env.step();
  return env.error().empty() && env.cycle() == cycle;
}

// single-beat writes to the plain window with their W beats withheld, so the host's W queue is full
std::vector<OpPtr> block_w_queue(Env& env, int host, int count, uint64_t page) {
  env.host[host]->w_gap = 1.0;
  std::vector<OpPtr> writes;
  for (int index = 0; index < count; ++index) {
    writes.push_back(env.host_write(host, 0x10 + index, window_base(host, kPlainWindow) + page + 0x40 * index,
                                    random_bytes(env.random, 32)));
  }
  return writes;
}

// watch memory writes that start inside [first, first + bytes)
struct MemoryWatch {
  uint64_t first = 0;
  uint64_t bytes = 0;
  uint64_t hits = 0;
  uint64_t addr = 0;
};

void watch_memory(Env& env, std::vector<MemoryWatch>& watches) {
  env.on_mem_write = [&watches](const MemWrite& write) {
    for (MemoryWatch& watch : watches) {
      if (write.addr >= watch.first && write.addr < watch.first + watch.bytes) {
        ++watch.hits;
        watch.addr = write.addr;
      }
    }
  };
}

// a persistent write accepted before the fall, still in its lookup behind a full W queue (or through it, with one
// blocker fewer), is dropped at the fall. It must set GRP_ERR and its epoch's error bit, so the new driver's first
// flush reports error even after it clears GRP_ERR.
std::string lost_write_round(Env& env, TestRun& run, int host, int blockers, uint64_t page) {
  const int group = 1;
  const uint32_t sync_before = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
  if (!env.error().empty()) return env.error();

  std::vector<MemoryWatch> watches = {{window_xlat(host, group) + page, 0x1000}};
  watch_memory(env, watches);
  std::vector<OpPtr> writes = block_w_queue(env, host, blockers, page);
  OpPtr lost = env.host_write(host, 0x20, window_base(host, group) + page + 0x80, random_bytes(env.random, 32));
  if (!env.run_until([&] { return lost->accepted; }, 200)) return stuck(env, "the persistent write was not accepted");
  const uint64_t accepted = lost->accept_cycle;

  // fall at t+4, W beats from t+6, rise at t+16
  if (!step_to(env, accepted + 4)) return env.error();
  env.set_link(host, false);
  if (!step_to(env, accepted + 6)) return env.error();
  env.host[host]->w_gap = 0.0;
  if (!step_to(env, accepted + 16)) return env.error();
  env.set_link(host, true);
  env.run(2);
  writes.push_back(lost);
  for (const OpPtr& write : writes) {
    if (!env.wait_op(write)) return env.error();
    if (write->bresp != Resp::slverr) return describe(write) + " with its W beat after the fall got OKAY";
  }

  const std::string label = std::to_string(blockers) + " writes ahead: ";
  const uint32_t error = env.reg_read_wait(host, group_register(group, reg::kGroupErr));
  env.reg_write(host, group_register(group, reg::kGroupErr), 1);
  OpPtr sync = env.reg_read(host, reg::kFlushSync + 4 * group, 0x21);
  if (!env.wait_op(sync)) return env.error();
  env.run(20);
  env.on_mem_write = nullptr;
  const uint32_t expected_seq = (sync_before + 1) & 0xFFFF;
  const uint32_t word = Env::read_word(sync);
  run.figures.push_back(label + "GRP_ERR " + std::to_string(error) + ", FLUSH_SYNC " + hex_text(word));
  if (watches[0].hits)
    return label + "the persistent write dropped at the fall reached memory at " + hex_text(watches[0].addr);
  if (error != 1) return label + "GRP_ERR[1] reads " + std::to_string(error) + " after the rise, expected 1";
  if (sync->rresp.empty() || sync->rresp[0] != Resp::okay) return label + "the new driver's FLUSH_SYNC got an error";
  if (word != ((2u << 16) | expected_seq)) {
    return label + "FLUSH_SYNC after the GRP_ERR clear returned " + hex_text(word) +
           ", expected status 2 with sequence " + std::to_string(expected_seq);
  }
  return {};
}

std::string test_link_lookup_write(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 1;
  map_windows(env, host, kPlainWindow + 1);
  if (!env.error().empty()) return env.error();

  env.scoreboard.persistent_errors_expected = true;
  for (const int blockers : {kBlockers, kBlockers - 1}) {
    const std::string result = lost_write_round(env, run, host, blockers, 0x1000 * uint64_t(blockers));
    if (!result.empty()) return result;
  }
  return finish(env);
}

// FLUSH_SYNC with the fall 1 to 4 cycles after its AR handshake. It was accepted, so it takes its sequence number
// and completes silently: GRP_SEQ's assigned and completed numbers both advance by one.
std::string test_link_lookup_sync(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  const int group = 2;
  map_windows(env, host, kPlainWindow + 1);
  if (!env.error().empty()) return env.error();

  std::string pattern;
  for (uint64_t delay = 1; delay <= 4; ++delay) {
    const uint32_t before = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
    env.run(8);
    if (!env.error().empty()) return env.error();

    const uint64_t handshake = env.cycle();
    OpPtr sync = env.reg_read(host, reg::kFlushSync + 4 * group, 0x30 + static_cast<uint32_t>(delay));
    if (!step_to(env, handshake + delay)) return env.error();
    const uint64_t fall = env.cycle();
    env.set_link(host, false);
    env.run(12);
    env.set_link(host, true);
    env.run(2);
    if (!env.wait_op(sync)) return env.error();
    const std::string label = "fall " + std::to_string(delay) + " cycles after the FLUSH_SYNC handshake: ";
    if (!sync->accepted || sync->accept_cycle != handshake) {
      return label + "the AR handshake came in cycle " + std::to_string(sync->accept_cycle) + ", not " +
             std::to_string(handshake) + ", so the case was not reached";
    }

    // answered on R before the fall only if it completed by then
    const uint32_t assigned = ((before & 0xFFFF) + 1) & 0xFFFF;
    if (sync->first_response_cycle < fall) {
      if (sync->rresp.empty() || sync->rresp[0] != Resp::okay || Env::read_word(sync) != ((1u << 16) | assigned))
        return label + "FLUSH_SYNC answered before the fall returned " + hex_text(Env::read_word(sync));
      pattern += 'R';
    } else {
      if (!all_slverr(sync)) return label + "FLUSH_SYNC answered after the fall did not get SLVERR with zero data";
      pattern += 'S';
    }

    const uint32_t expected = (assigned << 16) | assigned;
    uint32_t seq = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
    for (int poll = 0; poll < 20 && seq != expected && env.error().empty(); ++poll)
      seq = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
    if (!env.error().empty()) return env.error();
    if (seq != expected) {
      return label + "GRP_SEQ[2] reads " + hex_text(seq) + " after the rise, " + hex_text(before) +
             " before, expected " + hex_text(expected);
    }
  }
  run.figures.push_back("FLUSH_SYNC answers for falls 1 to 4 cycles after the handshake (S SLVERR, R data): " +
                        pattern);

  // FLUSH_REQ with its W beat after the fall
  const uint32_t before = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
  env.host[host]->w_gap = 1.0;
  OpPtr request = env.reg_write(host, reg::kFlushReq, (uint32_t(group) << 16) | 0x77, 0x38);
  if (!env.run_until([&] { return request->accepted; }, 200)) return stuck(env, "FLUSH_REQ not accepted");
  if (!step_to(env, request->accept_cycle + 2)) return env.error();
  env.set_link(host, false);
  if (!step_to(env, request->accept_cycle + 4)) return env.error();
  env.host[host]->w_gap = 0.0;
  env.run(10);
  env.set_link(host, true);
  env.run(2);
  if (!env.wait_op(request)) return env.error();
  if (request->bresp != Resp::slverr) return "FLUSH_REQ with its W beat after the fall got OKAY";
  env.run(20);
  const uint32_t after = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
  if (!env.error().empty()) return env.error();
  if (after != before)
    return "GRP_SEQ[2] went from " + hex_text(before) + " to " + hex_text(after) +
           " for a FLUSH_REQ whose W beat came after the fall";
  return finish(env);
}

// a refused write and a refused read accepted before the fall, held in their lookup behind a full W queue until
// after it. They push no fault record and FAULT_CNT does not count them.
std::string test_link_lookup_refused(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 3;
  map_windows(env, host, kPlainWindow + 1);
  if (!env.error().empty()) return env.error();
  const uint16_t fault_count = GDV_AREG_FAULT_CNT(host);
  const uint32_t counted = env.apb_read(fault_count);

  std::vector<OpPtr> ops = block_w_queue(env, host, kBlockers, 0);
  const uint64_t unmapped = window_base(host, 15) + 0x800000ull;
  OpPtr write = env.host_write(host, 0x20, unmapped, random_bytes(env.random, 32));
  OpPtr read = env.host_read(host, 0x21, unmapped + 0x1000, 32);
  if (!env.run_until([&] { return read->accepted; }, 200)) return stuck(env, "the refused accesses were not accepted");
  const uint64_t accepted = write->accept_cycle;
  if (!step_to(env, accepted + 4)) return env.error();
  if (read->accept_cycle >= env.cycle()) return "the refused read was not accepted before the fall";
  env.set_link(host, false);
  if (!step_to(env, accepted + 6)) return env.error();
  env.host[host]->w_gap = 0.0;
  if (!step_to(env, accepted + 16)) return env.error();
  env.set_link(host, true);
  env.run(2);
  ops.push_back(write);
  ops.push_back(read);
  for (const OpPtr& op : ops) {
    if (!env.wait_op(op)) return env.error();
    if (!all_slverr(op)) return describe(op) + " cut by the fall did not get SLVERR";
  }

  env.run(40);
  const uint32_t queued = env.reg_read_wait(host, reg::kFaultCount);
  const uint32_t count = env.apb_read(fault_count);
  if (!env.error().empty()) return env.error();
  if (queued != 0) return "FAULT_COUNT reads " + std::to_string(queued) + " after the rise, expected 0";
  if (count != counted)
    return "FAULT_CNT went from " + std::to_string(counted) + " to " + std::to_string(count) +
           " for refused accesses whose lookup the fall cut";
  return finish(env);
}

// requests handshaken in the fall cycle, during the link-down and in the rise cycle are answered SLVERR with no side
// effect: a FLUSH_SYNC takes no sequence number, a persistent write sets no GRP_ERR and never reaches memory, and a
// refused access pushes no fault record and is not counted.
std::string test_link_fall_handshake(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 0;
  const int group = 3;
  map_windows(env, host, kPlainWindow + 1);
  if (!env.error().empty()) return env.error();
  const uint16_t fault_count = GDV_AREG_FAULT_CNT(host);
  const uint32_t counted = env.apb_read(fault_count);
  const uint32_t seq_before = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
  std::vector<MemoryWatch> watches = {{window_xlat(host, group), 0x10000}};
  watch_memory(env, watches);

  const char* names[] = {"fall cycle", "link-down", "rise cycle"};
  for (int position = 0; position < 3; ++position) {
    env.run(8);
    const uint64_t fall = env.cycle();
    const uint64_t rise = fall + 10;
    const uint64_t issue = position == 0 ? fall : position == 1 ? fall + 4 : rise;
    env.set_link(host, false);
    if (!step_to(env, issue)) return env.error();
    if (position == 2) env.set_link(host, true);

    // one request per cycle, the write's beat with its AW
    std::vector<OpPtr> ops;
    const uint64_t offset = 0x1000 * uint64_t(position);
    ops.push_back(env.host_write(host, 0x40, window_base(host, group) + offset, random_bytes(env.random, 32)));
    if (!step_to(env, issue + 1)) return env.error();
    if (position == 2) {
      // only the write can meet the rise cycle itself, the others come after it
      if (!env.wait_op(ops[0])) return env.error();
    } else {
      ops.push_back(env.reg_read(host, reg::kFlushSync + 4 * group, 0x41));
      ops.push_back(env.host_read(host, 0x42, window_base(host, 15) + 0x800000ull + offset, 32));
      if (!step_to(env, rise)) return env.error();
      env.set_link(host, true);
    }
    env.run(2);
    for (const OpPtr& op : ops) {
      if (!env.wait_op(op)) return env.error();
      const uint64_t at = op->accept_cycle;
      if (at < fall || at > rise) {
        return std::string(names[position]) + ": " + describe(op) + " was handshaken in cycle " + std::to_string(at) +
               ", outside the link-down " + std::to_string(fall) + " to " + std::to_string(rise) +
               ", so the case was not reached";
      }
      if (!all_slverr(op)) return std::string(names[position]) + ": " + describe(op) + " did not get SLVERR";
    }
    if (position == 0 && ops[0]->accept_cycle != fall)
      return "the write was handshaken in cycle " + std::to_string(ops[0]->accept_cycle) + ", not in the fall cycle";
    if (position == 2 && ops[0]->accept_cycle != rise)
      return "the write was handshaken in cycle " + std::to_string(ops[0]->accept_cycle) + ", not in the rise cycle";
  }

  env.run(40);
  const uint32_t error = env.reg_read_wait(host, group_register(group, reg::kGroupErr));
  const uint32_t seq = env.reg_read_wait(host, group_register(group, reg::kGroupSeq));
  const uint32_t queued = env.reg_read_wait(host, reg::kFaultCount);
  const uint32_t count = env.apb_read(fault_count);
  env.on_mem_write = nullptr;
  if (!env.error().empty()) return env.error();
  if (watches[0].hits) return "a write handshaken during the link-down reached memory at " + hex_text(watches[0].addr);
  if (error != 0) return "GRP_ERR[3] set by writes handshaken during the link-down";
  if (seq != seq_before) return "GRP_SEQ[3] went from " + hex_text(seq_before) + " to " + hex_text(seq);
  if (queued != 0 || count != counted) return "a refused access during the link-down was recorded or counted";

  // the next flush of the group takes the next number and succeeds
  OpPtr sync = env.reg_read(host, reg::kFlushSync + 4 * group, 0x43);
  if (!env.wait_op(sync)) return env.error();
  const uint32_t next = ((seq_before & 0xFFFF) + 1) & 0xFFFF;
  if (Env::read_word(sync) != ((1u << 16) | next))
    return "the first FLUSH_SYNC after the link-down returned " + hex_text(Env::read_word(sync)) +
           ", expected status 1 with sequence " + std::to_string(next);
  return finish(env);
}

// fault record of a miss, as FAULT_HEAD shows it
std::string expect_miss_record(Env& env, int host, const OpPtr& op, const std::string& label) {
  const uint32_t count = env.reg_read_wait(host, reg::kFaultCount);
  const uint32_t low = env.reg_read_wait(host, reg::kFaultHead);
  const uint32_t high = env.reg_read_wait(host, reg::kFaultHead + 4);
  const uint32_t info = env.reg_read_wait(host, reg::kFaultHead + 8);
  if (!env.error().empty()) return env.error();
  if (count != 1) return label + "FAULT_COUNT reads " + std::to_string(count) + ", expected 1";
  const uint32_t expected_info = (op->id & 0xFF) | uint32_t(op->len) << 8 | uint32_t(op->user & 7) << 16 |
                                 uint32_t(op->write) << 19 | 1u << 20 | uint32_t(op->size & 7) << 24 |
                                 uint32_t(op->burst & 3) << 28;
  if (low != static_cast<uint32_t>(op->addr) || high != static_cast<uint32_t>(op->addr >> 32) ||
      info != expected_info) {
    return label + "fault record " + hex_text(low) + " " + hex_text(high) + " " + hex_text(info) + ", expected " +
           hex_text(static_cast<uint32_t>(op->addr)) + " " + hex_text(static_cast<uint32_t>(op->addr >> 32)) + " " +
           hex_text(expected_info) + " (cause 1)";
  }
  env.reg_write(host, reg::kFaultPop, 0);
  return {};
}

// a request to window 0 waits in the accept stage behind a fifth write held by the full W queue. Firmware moves
// window 0 from region X0 to X1 with the reprogramming sequence meanwhile. The window was disabled while the request
// waited, so the request is a miss and nothing lands in either region.
std::string test_window_wait_reprogram(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  map_windows(env, host, kPlainWindow + 1);
  if (!env.error().empty()) return env.error();
  const uint64_t offset = 0x8d580;
  std::vector<uint64_t> regions = {window_xlat(host, 0), window_xlat(host, 8), window_xlat(host, 9)};

  for (int round = 0; round < 2; ++round) {
    const bool write = round == 0;
    const std::string label = std::string(write ? "write" : "read") + " behind the waiting fifth write: ";
    std::vector<MemoryWatch> watches = {{regions[round] + offset - 0x80, 0x100},
                                        {regions[round + 1] + offset - 0x80, 0x100}};
    watch_memory(env, watches);

    std::vector<OpPtr> ahead = block_w_queue(env, host, kBlockers + 1, 0x10000 * uint64_t(round + 1));
    const uint64_t addr = window_base(host, 0) + offset;
    OpPtr waiting = write ? env.host_write(host, 0x28, addr, random_bytes(env.random, 32))
                          : env.host_read(host, 0x28, addr, 32);
    if (!env.run_until([&] { return waiting->accepted; }, 200))
      return stuck(env, label + "the request to window 0 was not accepted");
    env.run(4);

    // reprogramming sequence
    env.apb_write(host_apb(host, reg::kApbWinClrEn), 1);
    uint32_t busy = 1;
    for (int poll = 0; poll < 50 && (busy & 1) && env.error().empty(); ++poll)
      busy = env.apb_read(host_apb(host, reg::kApbWinBusy));
    if (busy & 1) return label + "WIN_BUSY bit 0 did not clear";
    env.apb_write(window_apb(host, 0, reg::kApbWinXlatLo), static_cast<uint32_t>(regions[round + 1]) & 0xFFFFF000u);
    env.apb_write(window_apb(host, 0, reg::kApbWinXlatHi), static_cast<uint32_t>(regions[round + 1] >> 32));
    env.apb_write(host_apb(host, reg::kApbWinSetEn), 1);
    if (!env.error().empty()) return env.error();
    if (waiting->done) return label + "the request to window 0 was answered before the W beats were sent";

    env.host[host]->w_gap = 0.0;
    for (const OpPtr& op : ahead) {
      if (!env.wait_op(op)) return env.error();
      if (op->bresp != Resp::okay) return label + describe(op) + " to the plain window got an error";
    }
    if (!env.wait_op(waiting)) return env.error();
    env.run(40);
    env.on_mem_write = nullptr;
    if (!env.error().empty()) return env.error();
    if (watches[1].hits) return label + "it landed in the new region at " + hex_text(watches[1].addr);
    if (watches[0].hits) return label + "it landed in the old region at " + hex_text(watches[0].addr);
    if (!all_slverr(waiting))
      return label + describe(waiting) + " hit window 0, which was disabled while it waited, expected SLVERR";
    const std::string result = expect_miss_record(env, host, waiting, label);
    if (!result.empty()) return result;
  }
  return finish(env);
}

// AW to window 1 and AR to window 0 handshaken in one cycle t, or the AR alone in t, with window 0 disabled until a
// WIN_SET_EN whose access cycle is t + delay. The enable holds from the cycle after that access, so the read hits only
// if the window is enabled from t+1, that is for delay 0 or less, and misses otherwise.
std::string test_window_pair_enable(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 3;
  map_windows(env, host, 2);
  env.apb_write(host_apb(host, reg::kApbWinClrEn), 1);
  if (!env.error().empty()) return env.error();
  env.host[host]->pair_address = true;

  uint64_t apb_done = 0;
  ApbOpPtr enable;
  env.on_cycle = [&] {
    if (enable && enable->done && !apb_done) apb_done = env.cycle() - 1;
  };

  std::string pattern;
  for (const bool paired : {true, false}) {
    pattern += paired ? " paired " : " lone ";
    for (int delay = -2; delay <= 3; ++delay) {
      const std::string label = std::string(paired ? "AW and AR in one cycle" : "lone AR") +
                                ", WIN_SET_EN access at t" + (delay < 0 ? "" : "+") + std::to_string(delay) + ": ";
      env.run(6);
      const uint64_t handshake = env.cycle() + 4;
      const uint64_t apb_issue = handshake + delay - 1;
      apb_done = 0;
      enable.reset();
      OpPtr write;
      OpPtr read;
      const uint64_t page = 0x1000 * uint64_t(delay + 4) + (paired ? 0x10000 : 0);
      for (uint64_t cycle = env.cycle(); cycle <= std::max(handshake, apb_issue); ++cycle) {
        if (!step_to(env, cycle)) return env.error();
        if (cycle == apb_issue) enable = env.apb(host_apb(host, reg::kApbWinSetEn), true, 1);
        if (cycle == handshake) {
          if (paired) write = env.host_write(host, 0x50, window_base(host, 1) + page, random_bytes(env.random, 32));
          read = env.host_read(host, 0x51, window_base(host, 0) + page + 0x40, 32);
        }
      }
      if (!env.run_until([&] { return enable->done && read->done && (!write || write->done); }, 2000))
        return stuck(env, label + "not answered");
      if (read->accept_cycle != handshake || (write && write->accept_cycle != handshake) ||
          apb_done != handshake + delay) {
        return label + "AR in cycle " + std::to_string(read->accept_cycle) +
               (write ? ", AW in cycle " + std::to_string(write->accept_cycle) : std::string()) +
               ", WIN_SET_EN in cycle " + std::to_string(apb_done) + ", planned " + std::to_string(handshake) +
               " and " + std::to_string(handshake + delay) + ", so the case was not reached";
      }
      if (write && write->bresp != Resp::okay) return label + "the write to window 1 got an error";

      const bool hit = read->rresp.size() == 1 && read->rresp[0] == Resp::okay;
      pattern += hit ? 'H' : 'M';
      if (delay <= 0 && !hit) return label + "the read missed window 0, which was enabled from t+1";
      if (delay > 0) {
        if (!all_slverr(read))
          return label + "the read hit window 0, which was disabled in t+1, expected a miss with SLVERR";
        const std::string result = expect_miss_record(env, host, read, label);
        if (!result.empty()) return result;
      }
      env.apb_write(host_apb(host, reg::kApbWinClrEn), 1);
      if (!env.error().empty()) return env.error();
    }
  }
  env.on_cycle = nullptr;
  run.figures.push_back("read outcome for WIN_SET_EN at t-2 to t+3, H hit, M miss:" + pattern);
  env.apb_write(host_apb(host, reg::kApbWinSetEn), 1);
  return finish(env);
}

}  // namespace

const std::vector<TestEntry>& lookup_tests() {
  static const std::vector<TestEntry> tests = {
      {"link_lookup_write", test_link_lookup_write},
      {"link_lookup_sync", test_link_lookup_sync},
      {"link_lookup_refused", test_link_lookup_refused},
      {"link_fall_handshake", test_link_fall_handshake},
      {"window_wait_reprogram", test_window_wait_reprogram},
      {"window_pair_enable", test_window_pair_enable},
  };
  return tests;
}

}  // namespace gdv
