#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "gdv_env.h"
#include "gdv_model_mirror.h"
#include "gdv_model_util.h"
#include "gdv_scoreboard_mirror.h"
#include "gdv_test_util.h"
#include "gdv_tests.h"

namespace gdv {

namespace {

using model::MirrorModel;
using model::MirrorState;
using model::MirrorWrite;
using model::Treatment;
namespace mreg = model::mirror_reg;

constexpr uint64_t kNone = model::kNoCycle;

// window 5 of every host is persistent in group 1 and lands on one memory region that no host owns
constexpr int kSharedWindow = 5;
constexpr uint64_t kShared = 0x0000050000000000ull;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

const char* resp_text(Resp resp) { return model::resp_name(resp); }

std::string cycle_text(uint64_t cycle) { return cycle == kNone ? std::string("never") : std::to_string(cycle); }

// the harness with the engine's model and scoreboard on every port event
struct Rig {
  explicit Rig(TestRun& run)
      : model(model::make_mirror_model()),
        env(run.seed, run.argc, run.argv),
        board(env.fabric->image(), env.link->image(), *model) {
    model->set_strict_timing(true);
    env.attach_model(model.get());
    env.attach_model(&board);
  }

  std::unique_ptr<MirrorModel> model;
  Env env;
  MirrorScoreboard board;
};

// the model stepped as far as the harness has gone
MirrorModel& view(Rig& rig) {
  rig.model->settle(rig.env.cycle());
  return *rig.model;
}

std::string bring_up(Rig& rig) {
  Env& env = rig.env;
  env.start();
  for (int host = 0; host < kHosts; ++host) {
    map_windows(env, host, 5);
    WindowSetup setup;
    setup.base = window_base(host, kSharedWindow);
    setup.size_log2 = kWindowSizeLog2;
    setup.xlat = kShared;
    setup.group = 1;
    env.map_window(host, kSharedWindow, setup);
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  return env.error();
}

uint64_t memory_of(int host, int window, uint64_t offset) {
  return (window == kSharedWindow ? kShared : window_xlat(host, window)) + offset;
}

std::string enable(Rig& rig, uint32_t base, uint32_t timeout = mreg::kTimeoutReset) {
  Env& env = rig.env;
  env.link->expected_base = base;
  env.mirror_write(mreg::kBase, base);
  env.mirror_write(mreg::kTimeout, timeout);
  env.mirror_write(mreg::kCtrl, mreg::kEn);
  if (!env.error().empty()) return env.error();
  env.run(2);
  if (view(rig).state() != MirrorState::sync) return "EN with the link up did not enter SYNC";
  return {};
}

// one access of the engine's APB, waited for; refusals are the caller's to check
ApbOpPtr access(Env& env, uint16_t addr, bool write, uint32_t data, uint8_t strb = 0xF) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->write = write;
  op->wdata = data;
  op->strb = write ? strb : 0;
  env.mirror_apb->submit(op);
  if (!env.run_until([&] { return op->done; }, 1000) && env.error().empty())
    env.fail("mirror APB access to " + hex(addr) + " never completed");
  return op;
}

// the access completes in the given cycle: setup one cycle before, a write's access phase in it
ApbOpPtr access_at(Env& env, uint64_t cycle, uint16_t addr, bool write, uint32_t data) {
  while (env.cycle() + 1 < cycle && env.error().empty()) env.step();
  return access(env, addr, write, data);
}

std::string refused(Env& env, uint16_t addr, uint32_t data, const char* what, uint8_t strb = 0xF) {
  ApbOpPtr op = access(env, addr, true, data, strb);
  if (!env.error().empty()) return env.error();
  return op->slverr ? std::string() : std::string(what) + " taken without PSLVERR";
}

std::string taken(Env& env, uint16_t addr, uint32_t data, const char* what) {
  ApbOpPtr op = access(env, addr, true, data);
  if (!env.error().empty()) return env.error();
  return op->slverr ? std::string(what) + " refused with PSLVERR" : std::string();
}

// MIRROR_STATE shows the state and no link burst outstanding or owed
std::string expect_idle(Env& env, MirrorState state) {
  const uint32_t value = env.mirror_read(mreg::kState);
  if (!env.error().empty()) return env.error();
  if ((value & 3) != uint32_t(state))
    return "MIRROR_STATE reads " + hex(value) + ", expected state " + model::state_name(state);
  if ((value >> mreg::kOutstandingShift) & mreg::kCountMask || (value >> mreg::kOwedShift) & mreg::kCountMask)
    return "MIRROR_STATE reads " + hex(value) + " with the ports idle, expected no outstanding or owed link burst";
  return {};
}

// a host write of at most 256 bytes within one block, and the memory address of the bridge write it becomes
struct Sent {
  OpPtr op;
  int host = 0;
  uint64_t memory = 0;
};

Sent send(Env& env, int host, int window, uint64_t offset, const std::vector<uint8_t>& data, uint32_t id = 1) {
  Sent sent;
  sent.op = env.host_write(host, id, window_base(host, window) + offset, data);
  sent.host = host;
  sent.memory = memory_of(host, window, offset);
  return sent;
}

// the model's record of the bridge write that carries a host write, once it has reached the engine
const MirrorWrite* find(Rig& rig, const Sent& sent) {
  if (!sent.op || !sent.op->accepted) return nullptr;
  const MirrorWrite* write = view(rig).latest_write(sent.memory & ~uint64_t{63}, static_cast<uint32_t>(sent.host));
  return write && write->bridge_aw > sent.op->accept_cycle ? write : nullptr;
}

const MirrorWrite* wait_left(Rig& rig, const Sent& sent, uint64_t timeout = 5000) {
  const MirrorWrite* found = nullptr;
  rig.env.run_until(
      [&] {
        found = find(rig, sent);
        return found && found->leave != kNone;
      },
      timeout);
  return found && found->leave != kNone ? found : nullptr;
}

// the host's own B is posted, so a write is done once the engine has given its B to the bridge
std::string wait_all(Rig& rig, const std::vector<Sent>& writes, uint64_t timeout = 20000) {
  for (const Sent& sent : writes) {
    const MirrorWrite* found = nullptr;
    const bool done = rig.env.run_until(
        [&] {
          found = find(rig, sent);
          return found && found->bridge_b != kNone;
        },
        timeout);
    if (!done) {
      if (!rig.env.error().empty()) return rig.env.error();
      return "write to " + hex(sent.memory) + " of host " + std::to_string(sent.host) + " not answered to the bridge";
    }
  }
  return {};
}

// every byte of the host write at its memory address in the image
std::string in_image(const PersistImage& image, const char* name, uint64_t memory, const std::vector<uint8_t>& data) {
  for (size_t byte = 0; byte < data.size(); ++byte) {
    uint8_t value = 0;
    if (!image.read(memory + byte, &value, nullptr)) return std::string(name) + " lacks byte " + hex(memory + byte);
    if (value != data[byte])
      return std::string(name) + " holds " + hex(value) + " at " + hex(memory + byte) + ", written " + hex(data[byte]);
  }
  return {};
}

std::string compare_copies(Rig& rig) {
  Env& env = rig.env;
  view(rig).check_images(env.fabric->image(), env.partner_image(), env.cycle() - 1);
  return env.error();
}

// the model's verdict, its comparison of both images, and the bridge's end checks
std::string close(Rig& rig, MirrorState state) {
  Env& env = rig.env;
  if (!env.run_until([&] { return env.idle(); }, 30000)) return stuck(env, "ports not idle at the end");
  std::string result = expect_idle(env, state);
  if (!result.empty()) return result;
  if (!(result = compare_copies(rig)).empty()) return result;
  return finish(env);
}

std::string answered(Rig& rig, const Sent& sent, Resp expected, const std::string& what) {
  std::string result = wait_all(rig, {sent});
  if (!result.empty()) return result;
  const MirrorWrite* write = find(rig, sent);
  if (write->bridge_resp == expected) return {};
  return what + " answered " + resp_text(write->bridge_resp) + " to the bridge, expected " + resp_text(expected);
}

// both B of one write in one cycle, then the heads of two IDs completing in one cycle: the fabric B of one and the
// link B of the other are held and let go together
std::string same_cycle_b(Rig& rig, TestRun& run) {
  Env& env = rig.env;
  bool holding = true;
  uint64_t fabric_hold = memory_of(2, 0, 0x9000);
  uint64_t link_hold = fabric_hold;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == fabric_hold; };
  env.link->hold_b = [&](const MemWrite& write) { return holding && (write.addr & kLinkLocalMask) == link_hold; };
  Sent both = send(env, 2, 0, 0x9000, random_bytes(env.random, 256));
  env.run(900);
  holding = false;
  std::string result = wait_all(rig, {both});
  if (!result.empty()) return result;
  const MirrorWrite* write = find(rig, both);
  if (!write || write->fabric_b != write->link_b)
    return "fabric B and link B of one write not in one cycle, so the case was not reached";

  holding = true;
  fabric_hold = memory_of(0, 0, 0x9100);
  link_hold = memory_of(1, 0, 0x9100);
  Sent first = send(env, 0, 0, 0x9100, random_bytes(env.random, 256));
  Sent second = send(env, 1, 0, 0x9100, random_bytes(env.random, 256));
  env.run(900);
  holding = false;
  result = wait_all(rig, {first, second});
  env.fabric->hold_b = nullptr;
  env.link->hold_b = nullptr;
  if (!result.empty()) return result;
  const MirrorWrite* a = find(rig, first);
  const MirrorWrite* b = find(rig, second);
  if (!a || !b || a->fabric_b != b->link_b || a->link_b >= a->fabric_b || b->fabric_b >= b->link_b)
    return "the heads of IDs 0 and 1 did not complete in one cycle, so the case was not reached";
  run.figures.push_back("both B of one write in cycle " + std::to_string(write->fabric_b) +
                        ", two IDs completing in cycle " + std::to_string(a->fabric_b + 1) + " answered in " +
                        std::to_string(a->bridge_b) + " and " + std::to_string(b->bridge_b));
  return {};
}

// mirrored and unmirrored writes of every host, with the partner address of each copy checked by the model
std::string test_mirror_plain_and_mirrored(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;

  // in OFF a persistent write stays local
  const std::vector<uint8_t> early = random_bytes(env.random, 256);
  Sent off = send(env, 0, 0, 0x100, early);
  if (!(result = answered(rig, off, Resp::okay, "persistent write in OFF")).empty()) return result;

  if (!(result = enable(rig, 0x3A5)).empty()) return result;
  struct Issued {
    Sent sent;
    std::vector<uint8_t> data;
    bool persistent;
  };
  std::vector<Issued> issued;
  for (int host = 0; host < kHosts; ++host) {
    for (int window = 0; window < 5; ++window) {
      const uint64_t offset = 0x2000 + 0x400 * host + 0x100 * window;
      const size_t bytes = window == 4 ? 64 : 128 + 64 * (host % 2);
      Issued write;
      write.data = random_bytes(env.random, bytes);
      write.sent = send(env, host, window, offset, write.data, static_cast<uint32_t>(window));
      write.persistent = window < 4;
      issued.push_back(write);
    }
  }
  for (const Issued& write : issued) {
    if (!(result = answered(rig, write.sent, Resp::okay, "write")).empty()) return result;
  }
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle after the writes");

  for (const Issued& write : issued) {
    if (!write.persistent) {
      for (size_t byte = 0; byte < write.data.size(); ++byte) {
        if (env.fabric->memory().read(write.sent.memory + byte) != write.data[byte])
          return "fabric memory lacks byte " + hex(write.sent.memory + byte) + " of a non-persistent write";
      }
    } else if (!(result = in_image(env.fabric->image(), "local image", write.sent.memory, write.data)).empty()) {
      return result;
    }
    if (write.persistent) {
      if (!(result = in_image(env.partner_image(), "partner image", write.sent.memory, write.data)).empty())
        return result;
    } else if (env.partner_image().read(write.sent.memory, nullptr, nullptr)) {
      return "non-persistent write to " + hex(write.sent.memory) + " reached the partner";
    }
  }
  if (env.partner_image().read(window_xlat(0, 0) + 0x100, nullptr, nullptr))
    return "the write of OFF reached the partner";

  const model::MirrorStats& stats = view(rig).stats();
  run.figures.push_back("writes plain " + std::to_string(stats.plain) + ", mirrored " + std::to_string(stats.mirrored) +
                        ", link AW checked " + std::to_string(stats.link_aw));
  if (stats.mirrored != 16 || stats.link_aw != 16)
    return "expected 16 mirrored writes, model saw " + std::to_string(stats.mirrored);
  if (env.mirror_read(mreg::kMissed) != 0) return "MIRROR_MISSED counted a write";
  if (env.mirror_read(mreg::kHeld) != 0) return "MIRROR_HELD counted without an overlap";
  if (env.mirror_read(mreg::kStatus) != 0) return "MIRROR_STATUS set without an event";
  if (!(result = same_cycle_b(rig, run)).empty()) return result;
  return close(rig, MirrorState::sync);
}

// a 4 KiB record flushed in SYNC: at the record, every write of the group is in both images
std::string test_mirror_flush_record(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  if (!(result = enable(rig, 0x1F0)).empty()) return result;

  std::vector<Sent> ops;
  std::vector<std::vector<uint8_t>> data;
  for (int chunk = 0; chunk < 16; ++chunk) {
    data.push_back(random_bytes(env.random, 256));
    ops.push_back(send(env, 0, 1, 0x8000 + 256 * chunk, data.back(), static_cast<uint32_t>(chunk % 4)));
  }
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x2A);

  PersistImage local;
  PersistImage partner;
  uint64_t record_cycle = 0;
  env.on_cycle = [&] {
    if (record_cycle == 0 && env.scoreboard.records(0, 1) >= 1) {
      record_cycle = env.cycle();
      local = env.fabric->image();
      partner = env.partner_image();
    }
  };
  const bool recorded = env.run_until([&] { return record_cycle != 0; }, 20000);
  env.on_cycle = nullptr;
  if (!recorded) return stuck(env, "no flush record");
  if (env.scoreboard.last_record_status(0, 1) != 1)
    return "flush record status " + std::to_string(env.scoreboard.last_record_status(0, 1)) + ", expected success";
  for (int chunk = 0; chunk < 16; ++chunk) {
    const uint64_t memory = memory_of(0, 1, 0x8000 + 256 * chunk);
    if (!(result = in_image(local, "local image at the record", memory, data[chunk])).empty()) return result;
    if (!(result = in_image(partner, "partner image at the record", memory, data[chunk])).empty()) return result;
    const MirrorWrite* write = view(rig).latest_write(memory, 0);
    if (!write || !write->mirrored()) return "write to " + hex(memory) + " was not mirrored";
    if (write->link_b == kNone || write->link_b >= record_cycle)
      return "record at cycle " + std::to_string(record_cycle) + " before the link B of " + hex(memory);
  }
  run.figures.push_back("record at cycle " + std::to_string(record_cycle) + " after 16 mirrored writes");
  if (!(result = wait_all(rig, ops)).empty()) return result;
  return close(rig, MirrorState::sync);
}

// host 0 holds a block with its link B hung; host 1's write to the block waits, and host 2's write behind it
std::string test_mirror_overlap_hold(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  if (!(result = enable(rig, 0x0A1)).empty()) return result;

  env.link->hang(0, env.cycle());
  const uint64_t offset = 0x800;
  Sent first = send(env, 0, kSharedWindow, offset, random_bytes(env.random, 256));
  const MirrorWrite* holder = wait_left(rig, first);
  if (!holder) return stuck(env, "host 0's write never left the check");
  const std::vector<uint8_t> second_data = random_bytes(env.random, 64);
  Sent second = send(env, 1, kSharedWindow, offset + 0x40, second_data, 2);
  Sent third = send(env, 2, 0, 0x1000, random_bytes(env.random, 256), 3);
  env.run(1500);
  if (!env.error().empty()) return env.error();
  const MirrorWrite* held = find(rig, second);
  if (!held) return "host 1's write never reached the engine";
  if (held->leave != kNone) return "host 1's write left the check with host 0's write to its block outstanding";
  const MirrorWrite* behind = find(rig, third);
  if (behind && behind->leave != kNone) return "host 2's write passed the held write";
  const uint32_t held_cycles = env.mirror_read(mreg::kHeld);
  if (held_cycles < 1000) return "MIRROR_HELD reads " + std::to_string(held_cycles) + " after 1500 cycles of hold";

  const uint64_t release = env.cycle();
  env.link->release(0);
  if (!(result = wait_all(rig, {first, second, third})).empty()) return result;
  held = find(rig, second);
  holder = find(rig, first);
  behind = find(rig, third);
  if (!held || !holder || !behind) return "model lost the writes";
  if (held->leave <= holder->bridge_b) return "host 1's write left before host 0's B";
  if (behind->leave <= held->leave) return "host 2's write left before the held one";
  const uint32_t total = env.mirror_read(mreg::kHeld);
  run.figures.push_back("overlap held " + std::to_string(total) + " cycles, released " +
                        std::to_string(held->leave - release) + " cycles after the link B was let go");
  if (!(result = answered(rig, second, Resp::okay, "held write")).empty()) return result;

  // a held write is let go as plain when EN is cleared. The two writes share the block but not its bytes, because
  // the plain one may reach the fabric before the other.
  env.link->hang(0, env.cycle());
  const uint64_t next = 0xC00;
  Sent holder_again = send(env, 0, kSharedWindow, next + 0x80, random_bytes(env.random, 128));
  if (!wait_left(rig, holder_again)) return stuck(env, "host 0's write never left the check");
  Sent waiting = send(env, 1, kSharedWindow, next, random_bytes(env.random, 128), 2);
  env.run(300);
  const MirrorWrite* blocked = find(rig, waiting);
  if (!blocked || blocked->leave != kNone) return "host 1's second write was not held";
  env.mirror_write(mreg::kCtrl, 0);
  const uint64_t cleared = env.cycle() - 1;
  env.run(20);
  view(rig);
  if (blocked->leave != cleared + 1 || blocked->treatment != Treatment::plain)
    return "held write left in cycle " + cycle_text(blocked->leave) + " as " +
           model::treatment_name(blocked->treatment) + " after EN 0 in cycle " + std::to_string(cleared);
  env.link->release(0);
  if (!(result = wait_all(rig, {holder_again, waiting})).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
  env.mirror_write(mreg::kCtrl, mreg::kEn);
  return close(rig, MirrorState::sync);
}

// AWs of two IDs to one block in consecutive cycles, then the other ID's entry freed in the stage 1 compare cycle
// and in the first stage 2 cycle of a write to its block
std::string test_mirror_overlap_back_to_back(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  if (!(result = enable(rig, 0x0B2)).empty()) return result;

  // consecutive bridge AWs: both hosts submit together, host 1 later by a shifting delay
  bool consecutive = false;
  for (int attempt = 0; attempt < 8 && !consecutive; ++attempt) {
    const uint64_t offset = 0x10000 + 0x100 * attempt;
    Sent first = send(env, 0, kSharedWindow, offset, random_bytes(env.random, 256));
    env.run(attempt % 4);
    Sent second = send(env, 1, kSharedWindow, offset, random_bytes(env.random, 256));
    if (!(result = wait_all(rig, {first, second})).empty()) return result;
    const MirrorWrite* a = find(rig, first);
    const MirrorWrite* b = find(rig, second);
    if (!a || !b) return "model lost the back-to-back writes";
    const MirrorWrite* early = a->bridge_aw < b->bridge_aw ? a : b;
    const MirrorWrite* late = a->bridge_aw < b->bridge_aw ? b : a;
    if (late->bridge_aw == early->bridge_aw + 1) {
      consecutive = true;
      if (late->leave <= early->bridge_b) return "second of two back-to-back AWs left before the first one's B";
      run.figures.push_back("back-to-back AWs in cycles " + std::to_string(early->bridge_aw) + " and " +
                            std::to_string(late->bridge_aw) + ", second held until " + std::to_string(late->leave));
    }
  }
  if (!consecutive) return "no attempt put the two hosts' AWs in consecutive cycles, so the case was not reached";

  // free in the compare cycle: host 0's B released so that it lands where host 2's AW is in stage 1 (target 1)
  // or in its first stage 2 cycle (target 2). The delays from the release and the submission are measured.
  uint64_t release_to_b = 4;
  uint64_t submit_to_aw = 8;
  std::array<bool, 3> hit{};
  for (int attempt = 0; attempt < 12 && !(hit[1] && hit[2]); ++attempt) {
    const int target = hit[1] ? 2 : 1;
    const uint64_t offset = 0x20000 + 0x100 * attempt;
    env.link->hang(0, env.cycle());
    Sent first = send(env, 0, kSharedWindow, offset, random_bytes(env.random, 256));
    if (!wait_left(rig, first)) return stuck(env, "host 0's write never left the check");
    env.run(600);
    // the B lands at release + release_to_b, the AW at submit + submit_to_aw, stage 1 one cycle later
    const uint64_t release = env.cycle() + 60;
    const uint64_t submit = release + release_to_b - target - submit_to_aw;
    Sent second;
    while (env.cycle() < std::max(release, submit) + 1 && env.error().empty()) {
      if (env.cycle() == submit) second = send(env, 2, kSharedWindow, offset, random_bytes(env.random, 64));
      if (env.cycle() == release) env.link->release(0);
      env.step();
    }
    if (!second.op) return "the second write was never submitted";
    if (!(result = wait_all(rig, {first, second})).empty()) return result;
    const MirrorWrite* a = find(rig, first);
    const MirrorWrite* c = find(rig, second);
    if (!a || !c) return "model lost the writes";
    release_to_b = a->bridge_b - release;
    submit_to_aw = c->bridge_aw - submit;
    const int64_t position = static_cast<int64_t>(a->bridge_b) - static_cast<int64_t>(c->bridge_aw);
    if (position == 1 || position == 2) {
      hit[position] = true;
      run.figures.push_back("entry freed in cycle " + std::to_string(a->bridge_b) + ", stage " +
                            std::to_string(position) + " of the write accepted in " + std::to_string(c->bridge_aw) +
                            ", which left in " + std::to_string(c->leave));
    }
  }
  if (!hit[1] || !hit[2])
    return std::string("the free never landed in the ") + (!hit[1] ? "stage 1 compare" : "first stage 2") +
           " cycle, so the case was not reached";
  return close(rig, MirrorState::sync);
}

// a link SLVERR breaks the mirror; the group's flush reports the error, and RESUME restores mirroring
std::string test_mirror_link_slverr(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  if (!(result = enable(rig, 0x2C4)).empty()) return result;

  const uint64_t target = memory_of(0, 1, 0x3100);
  env.link->fail_b = [&](const MemWrite& write) { return (write.addr & kLinkLocalMask) == target; };
  std::vector<Sent> ops;
  for (int chunk = 0; chunk < 4; ++chunk)
    ops.push_back(send(env, 0, 1, 0x3000 + 0x100 * chunk, random_bytes(env.random, 256), static_cast<uint32_t>(chunk)));
  if (!(result = wait_all(rig, ops)).empty()) return result;
  if (!(result = answered(rig, ops[1], Resp::slverr, "write with a link SLVERR")).empty()) return result;
  if (view(rig).breaks().size() != 1 || view(rig).breaks()[0].causes != mreg::kLinkErr)
    return "the link SLVERR did not break the mirror on LINK_ERR alone";
  const uint32_t status = env.mirror_read(mreg::kStatus);
  if ((status & (mreg::kLinkErr | mreg::kMissedBit)) != (mreg::kLinkErr | mreg::kMissedBit))
    return "MIRROR_STATUS reads " + hex(status) + " after a link error";

  // the group learns of it
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x31);
  if (!env.run_until([&] { return env.scoreboard.records(0, 1) >= 1; }, 10000)) return stuck(env, "no record");
  if (env.scoreboard.last_record_status(0, 1) == 1) return "flush after a link error reported success";
  const uint32_t error = env.reg_read_wait(0, reg::kGroupBase + reg::kGroupStride + reg::kGroupErr);
  if (!(error & 1)) return "GRP_ERR of group 1 clear after a link error";

  env.link->fail_b = nullptr;
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "ports not idle after the break");
  if (!(result = expect_idle(env, MirrorState::broken)).empty()) return result;
  env.reg_write(0, reg::kGroupBase + reg::kGroupStride + reg::kGroupErr, 1);
  env.mirror_write(mreg::kStatus, mreg::kStatusMask);
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME with nothing outstanding")).empty()) return result;
  Sent after = send(env, 0, 1, 0x3800, random_bytes(env.random, 256));
  if (!(result = answered(rig, after, Resp::okay, "write after RESUME")).empty()) return result;
  const MirrorWrite* write = find(rig, after);
  if (!write || !write->mirrored()) return "write after RESUME not mirrored";
  return close(rig, MirrorState::sync);
}

// the link drops while a link burst is half sent: queued copies still go out, their B are dropped as owed
std::string test_mirror_link_down_midburst(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  if (!(result = enable(rig, 0x3D7)).empty()) return result;

  env.link->w_ready = 0.25;
  std::vector<Sent> ops;
  for (int chunk = 0; chunk < 12; ++chunk)
    ops.push_back(send(env, 0, 2, 0x100 * chunk, random_bytes(env.random, 256), static_cast<uint32_t>(chunk % 4)));
  const MirrorWrite* cut = nullptr;
  env.run_until(
      [&] {
        for (const MirrorWrite& write : view(rig).writes()) {
          if (write.link_first_w != kNone && write.link_last_w == kNone && write.index > 1) cut = &write;
        }
        return cut != nullptr;
      },
      5000);
  if (!cut) return stuck(env, "no link burst half sent");
  env.set_mirror_link(false);
  const uint64_t fall = env.cycle();
  env.run(200);
  env.set_mirror_link(true);
  env.link->w_ready = 1.0;
  if (!(result = wait_all(rig, ops)).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "ports not idle after the link-down");

  if (cut->link_last_w < fall) return "the link burst chosen was complete before the link fell";
  if (view(rig).breaks().empty() || view(rig).breaks()[0].cycle != fall + 1 ||
      !(view(rig).breaks()[0].causes & mreg::kLinkDown))
    return "no LINK_DOWN break in cycle " + std::to_string(fall + 1);
  if (view(rig).stats().link_b_dropped == 0) return "no owed link B was dropped";
  const uint32_t status = env.mirror_read(mreg::kStatus);
  if (status != (mreg::kLinkDown | mreg::kMissedBit))
    return "MIRROR_STATUS reads " + hex(status) + ", expected LINK_DOWN and MISSED only: owed SLVERR are dropped";
  for (const Sent& sent : ops) {
    const MirrorWrite* write = find(rig, sent);
    if (write && write->bridge_resp == Resp::okay && write->leave > fall)
      return "write that left the check after the fall answered OKAY";
  }
  run.figures.push_back("link fell in cycle " + std::to_string(fall) + " during the W of write " +
                        std::to_string(cut->index) + ", " + std::to_string(view(rig).stats().link_b_dropped) +
                        " owed link B dropped");
  if (!(result = expect_idle(env, MirrorState::broken)).empty()) return result;
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME after the owed B returned")).empty()) return result;
  Sent after = send(env, 0, 2, 0x2000, random_bytes(env.random, 256));
  if (!(result = answered(rig, after, Resp::okay, "write after RESUME")).empty()) return result;
  return close(rig, MirrorState::sync);
}

// a hung link times out in SYNC: the break fails every waiting write at the predicted cycle
std::string test_mirror_hang_timeout(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  const uint32_t timeout = 2000;
  if (!(result = enable(rig, 0x011, timeout)).empty()) return result;

  env.link->hang(-1, env.cycle());
  std::vector<Sent> ops;
  for (int chunk = 0; chunk < 4; ++chunk)
    ops.push_back(send(env, 0, 0, 0x100 * chunk, random_bytes(env.random, 256), static_cast<uint32_t>(chunk)));
  for (int chunk = 0; chunk < 2; ++chunk)
    ops.push_back(send(env, 1, 0, 0x100 * chunk, random_bytes(env.random, 128), static_cast<uint32_t>(chunk)));
  if (!wait_left(rig, ops[0])) return stuck(env, "the first write never left the check");
  uint64_t expiry = kNone;
  for (int id = 0; id < kHosts; ++id) expiry = std::min(expiry, view(rig).expiry_due(id));
  if (!(result = wait_all(rig, ops, timeout + 3000)).empty()) return result;
  for (const Sent& sent : ops) {
    if (!(result = answered(rig, sent, Resp::slverr, "write on a hung link")).empty()) return result;
  }
  if (view(rig).breaks().size() != 1 || view(rig).breaks()[0].cycle != expiry ||
      view(rig).breaks()[0].causes != mreg::kTimeoutBit)
    return "no TIMEOUT break in cycle " + std::to_string(expiry);
  run.figures.push_back("timeout break in cycle " + std::to_string(expiry) + ", " +
                        std::to_string(view(rig).breaks()[0].failed) + " writes failed");
  const uint32_t status = env.mirror_read(mreg::kStatus);
  if (status != (mreg::kTimeoutBit | mreg::kMissedBit)) return "MIRROR_STATUS reads " + hex(status);
  if (env.mirror_read(mreg::kMissed) != 6) return "MIRROR_MISSED does not count the 6 failed writes";

  env.link->release(-1);
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "owed link B never returned");
  if (!(result = expect_idle(env, MirrorState::broken)).empty()) return result;
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME after the hang")).empty()) return result;
  Sent after = send(env, 1, 0, 0x1000, random_bytes(env.random, 256));
  if (!(result = answered(rig, after, Resp::okay, "write after RESUME")).empty()) return result;
  return close(rig, MirrorState::sync);
}

// EN cleared on a hung link: the timeout still answers every waiting write, within MIRROR_TIMEOUT
std::string test_mirror_hang_en_cleared(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  const uint32_t timeout = 3000;
  if (!(result = enable(rig, 0x123, timeout)).empty()) return result;

  env.link->hang(-1, env.cycle());
  std::vector<Sent> ops;
  for (int chunk = 0; chunk < 16; ++chunk)
    ops.push_back(send(env, 0, 1, 0x100 * chunk, random_bytes(env.random, 256), static_cast<uint32_t>(chunk % 4)));
  if (!wait_left(rig, ops[15])) return stuck(env, "the writes never left the check");
  env.run(500);
  env.mirror_write(mreg::kCtrl, 0);
  env.run(2);
  if (view(rig).state() != MirrorState::off) return "EN 0 did not enter OFF";
  if (!(result = wait_all(rig, ops, timeout + 3000)).empty()) return result;

  uint64_t worst = 0;
  for (int chunk = 0; chunk < 16; ++chunk) {
    if (!(result = answered(rig, ops[chunk], Resp::slverr, "write on a hung link")).empty()) return result;
    const MirrorWrite* write = find(rig, ops[chunk]);
    if (!write || !write->mirrored() || !write->failed) return "write " + std::to_string(chunk) + " was not failed";
    const uint64_t bound = std::max(write->fabric_b, write->leave + timeout + 1) + 3;
    if (write->bridge_b > bound)
      return "write " + std::to_string(chunk) + " answered in cycle " + std::to_string(write->bridge_b) +
             ", after MIRROR_TIMEOUT (bound " + std::to_string(bound) + ")";
    worst = std::max(worst, write->bridge_b - write->leave);
  }
  run.figures.push_back("with EN cleared every hung write answered SLVERR at most " + std::to_string(worst) +
                        " cycles after it left the check (MIRROR_TIMEOUT " + std::to_string(timeout) + ")");
  if (!view(rig).breaks().empty()) return "a timeout in OFF broke the mirror";
  const uint32_t status = env.mirror_read(mreg::kStatus);
  if (status != (mreg::kStaleTimeout | mreg::kMissedBit)) return "MIRROR_STATUS reads " + hex(status);
  if (!(result = refused(env, mreg::kCtrl, mreg::kEn, "EN with owed link B")).empty()) return result;

  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x20);
  if (!env.run_until([&] { return env.scoreboard.records(0, 1) >= 1; }, 10000)) return stuck(env, "no record");
  if (env.scoreboard.last_record_status(0, 1) == 1) return "flush of failed writes reported success";

  env.link->release(-1);
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "owed link B never returned");
  if (!(result = expect_idle(env, MirrorState::off)).empty()) return result;
  if (!(result = taken(env, mreg::kCtrl, mreg::kEn, "EN after the owed B returned")).empty()) return result;
  env.reg_write(0, reg::kGroupBase + reg::kGroupStride + reg::kGroupErr, 1);
  Sent after = send(env, 0, 1, 0x2000, random_bytes(env.random, 256));
  if (!(result = answered(rig, after, Resp::okay, "write after EN")).empty()) return result;
  return close(rig, MirrorState::sync);
}

// an AW that leaves the check in the cycle of a link-down break: the link falls so that the break lands two cycles
// after the AW is taken from the bridge, with the delay from submission to that AW measured as it goes
std::string aw_in_break_cycle(Rig& rig, TestRun& run) {
  Env& env = rig.env;
  uint64_t delay = 0;
  for (int attempt = 0; attempt < 8; ++attempt) {
    const uint64_t offset = 0x6000 + 0x100 * attempt;
    const uint64_t submit = env.cycle();
    Sent op = send(env, 3, 0, offset, random_bytes(env.random, 256));
    if (attempt == 0) {
      std::string result = wait_all(rig, {op});
      if (!result.empty()) return result;
      const MirrorWrite* write = find(rig, op);
      if (!write) return "model lost the calibration write";
      delay = write->bridge_aw - submit;
      continue;
    }
    const uint64_t fall = submit + delay + 1;
    while (env.cycle() < fall && env.error().empty()) env.step();
    env.set_mirror_link(false);
    env.run(4);
    env.set_mirror_link(true);
    std::string result = wait_all(rig, {op});
    if (!result.empty()) return result;
    const MirrorWrite* write = find(rig, op);
    if (!write) return "model lost the write";
    delay = write->bridge_aw - submit;
    if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
    const bool hit = !view(rig).breaks().empty() && view(rig).breaks().back().cycle == write->leave;
    if (hit) {
      if (write->treatment != Treatment::broken) return "AW leaving in the break cycle not broken";
      const std::string answer = answered(rig, op, Resp::slverr, "write leaving in the break cycle");
      if (!answer.empty()) return answer;
      run.figures.push_back("AW left the check in the break cycle " + std::to_string(write->leave));
    }
    result = taken(env, mreg::kCmd, mreg::kResume, "RESUME after a link-down");
    if (!result.empty()) return result;
    if (hit) return {};
  }
  return "no AW left the check in a break cycle, so the case was not reached";
}

// the oldest waiting write's link B handshaken in the cycle before a timeout break and before a link-down break,
// so that it is matched in the break cycle; RESUME and mirrored traffic follow each
std::string test_mirror_break_cycle_b(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  const uint32_t timeout = 1500;
  if (!(result = enable(rig, 0x0DD, timeout)).empty()) return result;

  // timeout: release the hung B in the cycle before the expiry
  env.link->hang(0, env.cycle());
  Sent first = send(env, 0, 0, 0x000, random_bytes(env.random, 256));
  Sent second = send(env, 0, 0, 0x100, random_bytes(env.random, 256), 2);
  const MirrorWrite* oldest = wait_left(rig, first);
  if (!oldest) return stuck(env, "first write never left the check");
  const uint64_t expiry = oldest->leave + timeout + 1;
  while (env.cycle() < expiry - 1 && env.error().empty()) env.step();
  env.link->release(0);
  if (!(result = wait_all(rig, {first, second})).empty()) return result;
  oldest = find(rig, first);
  if (oldest->link_b != expiry - 1)
    return "link B of the oldest write in cycle " + cycle_text(oldest->link_b) + ", not " + std::to_string(expiry - 1) +
           ", so the case was not reached";
  if (view(rig).breaks().size() != 1 || view(rig).breaks()[0].cycle != expiry || !view(rig).breaks()[0].matched[0])
    return "no timeout break in cycle " + std::to_string(expiry) + " with the link B matched in it";
  if (!(result = answered(rig, first, Resp::okay, "write whose link B came in the break cycle")).empty()) return result;
  if (!(result = answered(rig, second, Resp::slverr, "younger write failed by the timeout")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "owed link B never returned");
  if (!(result = expect_idle(env, MirrorState::broken)).empty()) return result;
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME after the timeout break")).empty()) return result;
  env.mirror_write(mreg::kStatus, mreg::kStatusMask);
  std::vector<Sent> traffic;
  for (int chunk = 0; chunk < 4; ++chunk) traffic.push_back(send(env, chunk, 0, 0x4000, random_bytes(env.random, 256)));
  if (!(result = wait_all(rig, traffic)).empty()) return result;
  for (const Sent& sent : traffic) {
    if (!(result = answered(rig, sent, Resp::okay, "mirrored write after RESUME")).empty()) return result;
  }
  run.figures.push_back("timeout break in cycle " + std::to_string(expiry) + " with the link B of cycle " +
                        std::to_string(expiry - 1) + " matched in it");

  // link-down: hold the B until the fall cycle, then let it go as the link falls. The hold is consulted after the
  // controller's own cut of that cycle, so the B leaves in the fall cycle with its OKAY and every later burst is
  // cut from the next cycle.
  uint64_t fall = kNone;
  bool dropped = false;
  env.link->hold_b = [&](const MemWrite& write) {
    if ((write.id & 3) != 0) return false;
    if (env.cycle() < fall) return true;
    if (!dropped) {
      env.link->set_link_up(false);
      dropped = true;
    }
    return false;
  };
  Sent third = send(env, 0, 0, 0x200, random_bytes(env.random, 256));
  Sent fourth = send(env, 0, 0, 0x300, random_bytes(env.random, 256), 2);
  if (!wait_left(rig, fourth)) return stuck(env, "writes never left the check");
  env.run(800);
  fall = env.cycle() + 3;
  if (!env.run_until([&] { return dropped; }, 100)) return "the link never fell";
  env.run(100);
  env.link->hold_b = nullptr;
  env.set_mirror_link(true);
  if (!(result = wait_all(rig, {third, fourth})).empty()) return result;
  const MirrorWrite* held = find(rig, third);
  if (!held || held->link_b != fall || held->link_resp != Resp::okay)
    return "OKAY link B in cycle " + cycle_text(held ? held->link_b : kNone) + ", not in the fall cycle " +
           std::to_string(fall) + ", so the case was not reached";
  if (view(rig).breaks().size() != 2 || view(rig).breaks()[1].cycle != fall + 1 || !view(rig).breaks()[1].matched[0] ||
      view(rig).breaks()[1].causes != mreg::kLinkDown)
    return "no LINK_DOWN break in cycle " + std::to_string(fall + 1) + " with the link B matched in it";
  if (!(result = answered(rig, third, Resp::okay, "write whose link B came in the fall cycle")).empty()) return result;
  if (!(result = answered(rig, fourth, Resp::slverr, "younger write failed by the link-down")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "owed link B never returned");
  if (!(result = expect_idle(env, MirrorState::broken)).empty()) return result;
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME after the link-down break")).empty()) return result;
  traffic.clear();
  for (int chunk = 0; chunk < 4; ++chunk) traffic.push_back(send(env, chunk, 0, 0x5000, random_bytes(env.random, 256)));
  if (!(result = wait_all(rig, traffic)).empty()) return result;
  for (const Sent& sent : traffic) {
    if (!(result = answered(rig, sent, Resp::okay, "mirrored write after RESUME")).empty()) return result;
  }
  run.figures.push_back("link-down break in cycle " + std::to_string(fall + 1) + " with the OKAY link B of cycle " +
                        std::to_string(fall) + " matched in it");
  if (!(result = aw_in_break_cycle(rig, run)).empty()) return result;
  return close(rig, MirrorState::sync);
}

// a copy owed after a timeout break: RESUME refused until its B returns, then another host's write to the block
std::string test_mirror_resume_refused(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  const uint32_t timeout = 1500;
  if (!(result = enable(rig, 0x1EE, timeout)).empty()) return result;

  const uint64_t offset = 0x4400;
  env.link->hang(1, env.cycle());
  Sent stale = send(env, 1, kSharedWindow, offset, random_bytes(env.random, 256));
  if (!(result = wait_all(rig, {stale}, timeout + 3000)).empty()) return result;
  if (!(result = answered(rig, stale, Resp::slverr, "write timed out on the link")).empty()) return result;
  if (view(rig).breaks().size() != 1) return "the timeout did not break the mirror";
  if (!(result = refused(env, mreg::kCmd, mreg::kResume, "RESUME with a copy owed")).empty()) return result;
  const uint32_t state = env.mirror_read(mreg::kState);
  if (((state >> mreg::kOwedShift) & mreg::kCountMask) != 1)
    return "MIRROR_STATE reads " + hex(state) + ", expected one owed";

  // the owed copy lands at the partner now, after the host was told of the error
  env.link->release(1);
  if (!env.run_until([&] { return env.link->idle(); }, 5000)) return stuck(env, "owed link B never returned");
  env.run(4);
  const MirrorWrite* owed = find(rig, stale);
  if (!owed || owed->link_resp != Resp::okay) return "the owed copy did not land OKAY, so the case was not reached";
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME after the owed B")).empty()) return result;

  const std::vector<uint8_t> data = random_bytes(env.random, 256);
  Sent later = send(env, 2, kSharedWindow, offset, data);
  if (!(result = answered(rig, later, Resp::okay, "write of another host after RESUME")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
  if (!(result = in_image(env.fabric->image(), "local image", kShared + offset, data)).empty()) return result;
  if (!(result = in_image(env.partner_image(), "partner image", kShared + offset, data)).empty()) return result;
  return close(rig, MirrorState::sync);
}

// a write broken in BROKEN whose fabric B is held past a RESUME stays SLVERR, sets GRP_ERR and fails the flush
std::string test_mirror_broken_then_resume(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  if (!(result = enable(rig, 0x19A)).empty()) return result;

  env.set_mirror_link(false);
  env.run(20);
  env.set_mirror_link(true);
  env.run(5);
  if (view(rig).state() != MirrorState::broken) return "the link-down did not break the mirror";

  const uint64_t target = memory_of(0, 1, 0x6000);
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == target; };
  Sent broken = send(env, 0, 1, 0x6000, random_bytes(env.random, 256));
  const MirrorWrite* write = wait_left(rig, broken);
  if (!write) return stuck(env, "the write never left the check");
  if (write->treatment != Treatment::broken) return "write in BROKEN not treated as broken";
  env.run(400);
  if (!(result = taken(env, mreg::kCmd, mreg::kResume, "RESUME with only a broken write outstanding")).empty())
    return result;
  const uint64_t resumed = env.cycle() - 1;
  holding = false;
  if (!(result = wait_all(rig, {broken})).empty()) return result;
  env.fabric->hold_b = nullptr;
  if (write->fabric_b <= resumed) return "fabric B came before the RESUME, so the case was not reached";
  if (!(result = answered(rig, broken, Resp::slverr, "broken write completed in SYNC")).empty()) return result;
  if (!(env.reg_read_wait(0, reg::kGroupBase + reg::kGroupStride + reg::kGroupErr) & 1))
    return "GRP_ERR of group 1 clear after a broken write";
  env.reg_write(0, reg::kFlushReq, (1u << 16) | 0x19);
  if (!env.run_until([&] { return env.scoreboard.records(0, 1) >= 1; }, 10000)) return stuck(env, "no record");
  if (env.scoreboard.last_record_status(0, 1) == 1) return "flush over a broken write reported success";
  if (env.mirror_read(mreg::kMissed) != 1) return "MIRROR_MISSED does not count the broken write";
  run.figures.push_back("RESUME in cycle " + std::to_string(resumed) + ", fabric B of the broken write in cycle " +
                        std::to_string(write->fabric_b));
  return close(rig, MirrorState::sync);
}

// EN with an unmirrored persistent write outstanding: another host's mirrored write to the block waits for it
std::string test_mirror_en_unmirrored_outstanding(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;

  const uint64_t offset = 0x7700;
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.addr == kShared + offset; };
  Sent plain = send(env, 0, kSharedWindow, offset, random_bytes(env.random, 256));
  const MirrorWrite* first = wait_left(rig, plain);
  if (!first || first->treatment != Treatment::plain) return stuck(env, "plain write never left the check");
  if (!(result = enable(rig, 0x2EE)).empty()) return result;

  const std::vector<uint8_t> data = random_bytes(env.random, 256);
  Sent mirrored = send(env, 1, kSharedWindow, offset, data);
  env.run(600);
  const MirrorWrite* second = find(rig, mirrored);
  if (!second) return "host 1's write never reached the engine";
  if (second->leave != kNone) return "mirrored write left while the unmirrored one to its block was outstanding";
  holding = false;
  if (!(result = wait_all(rig, {plain, mirrored})).empty()) return result;
  env.fabric->hold_b = nullptr;
  view(rig);
  if (!second->mirrored() || second->leave <= first->bridge_b) return "mirrored write not held until the other's B";
  if (!(result = answered(rig, mirrored, Resp::okay, "mirrored write")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
  if (!(result = in_image(env.fabric->image(), "local image", kShared + offset, data)).empty()) return result;
  if (!(result = in_image(env.partner_image(), "partner image", kShared + offset, data)).empty()) return result;
  run.figures.push_back("mirrored write held " + std::to_string(second->leave - second->bridge_aw) +
                        " cycles behind the unmirrored one");
  return close(rig, MirrorState::sync);
}

// a fabric error with a good link copy: the fabric's error to the bridge, counted, no break
std::string test_mirror_fabric_error(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;
  if (!(result = enable(rig, 0x0FE)).empty()) return result;

  const uint64_t target = memory_of(0, 1, 0x1200);
  env.fabric->fail_b = [&](const MemWrite& write) { return write.addr == target; };
  const std::vector<uint8_t> data = random_bytes(env.random, 256);
  Sent failed = send(env, 0, 1, 0x1200, data);
  Sent good = send(env, 0, 1, 0x1300, random_bytes(env.random, 256), 2);
  if (!(result = wait_all(rig, {failed, good})).empty()) return result;
  env.fabric->fail_b = nullptr;
  if (!(result = answered(rig, failed, Resp::slverr, "write with a fabric error")).empty()) return result;
  if (!(result = answered(rig, good, Resp::okay, "write after it")).empty()) return result;
  if (!view(rig).breaks().empty()) return "a fabric error broke the mirror";
  if (env.mirror_read(mreg::kMissed) != 1) return "MIRROR_MISSED does not count the fabric error";
  if (env.mirror_read(mreg::kStatus) != mreg::kMissedBit) return "MIRROR_STATUS does not show MISSED alone";
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
  if (!(result = in_image(env.partner_image(), "partner image", target, data)).empty()) return result;
  if (env.fabric->image().read(target, nullptr, nullptr)) return "the failed write is in the local image";
  return close(rig, MirrorState::sync);
}

// every register: reset values, writable fields, each PSLVERR rule, W1C, the interrupt
std::string test_mirror_registers(TestRun& run) {
  Rig rig(run);
  Env& env = rig.env;
  std::string result = bring_up(rig);
  if (!result.empty()) return result;

  struct Reset {
    uint16_t addr;
    uint32_t value;
  };
  const Reset resets[] = {{mreg::kId, mreg::kBlockId},
                          {mreg::kCtrl, 0},
                          {mreg::kCmd, 0},
                          {mreg::kStatus, 0},
                          {mreg::kIrqEnable, 0},
                          {mreg::kState, 1u << mreg::kLinkUpShift},
                          {mreg::kBase, 0},
                          {mreg::kTimeout, mreg::kTimeoutReset},
                          {mreg::kMissed, 0},
                          {mreg::kHeld, 0}};
  for (const Reset& reset : resets) {
    const uint32_t value = env.mirror_read(reset.addr);
    if (!env.error().empty()) return env.error();
    if (value != reset.value)
      return "register " + hex(reset.addr) + " resets to " + hex(value) + ", expected " + hex(reset.value);
  }

  // addresses and strobes
  for (uint16_t addr : {uint16_t{0x02}, uint16_t{0x28}, uint16_t{0xFC}}) {
    ApbOpPtr op = access(env, addr, false, 0);
    if (!op->slverr) return "read of " + hex(addr) + " without PSLVERR";
  }
  if (!(result = refused(env, 0x06, 1, "write to an unaligned address")).empty()) return result;
  if (!(result = refused(env, 0x2C, 1, "write to an unused address")).empty()) return result;
  if (!(result = refused(env, mreg::kCtrl, mreg::kEn, "EN with partial strobes", 0x3)).empty()) return result;
  if (env.mirror_read(mreg::kCtrl) != 0) return "EN with partial strobes took effect";
  for (uint16_t addr : {mreg::kId, mreg::kState, mreg::kMissed, mreg::kHeld}) {
    if (!(result = taken(env, addr, 0xFFFFFFFF, "write to a read-only register")).empty()) return result;
  }
  if (env.mirror_read(mreg::kId) != mreg::kBlockId) return "MIRROR_ID changed by a write";

  // writable fields
  const Reset fields[] = {
      {mreg::kBase, mreg::kBaseMask}, {mreg::kTimeout, mreg::kTimeoutMask}, {mreg::kIrqEnable, mreg::kStatusMask}};
  for (const Reset& field : fields) {
    if (!(result = taken(env, field.addr, 0xFFFFFFFF, "write of all ones")).empty()) return result;
    if (env.mirror_read(field.addr) != field.value) return "register " + hex(field.addr) + " keeps bits it has not";
  }
  env.mirror_write(mreg::kIrqEnable, 0);
  env.mirror_write(mreg::kTimeout, 2000);
  env.mirror_write(mreg::kBase, 0x5A5);
  env.link->expected_base = 0x5A5;

  // refusals in OFF
  if (!(result = refused(env, mreg::kCmd, mreg::kResume, "RESUME in OFF")).empty()) return result;
  if (!(result = taken(env, mreg::kCmd, 0, "MIRROR_CMD without RESUME")).empty()) return result;
  env.set_mirror_link(false);
  env.run(3);
  if (!(result = refused(env, mreg::kCtrl, mreg::kEn, "EN with the link down")).empty()) return result;
  if ((env.mirror_read(mreg::kState) >> mreg::kLinkUpShift) & 1) return "MIRROR_STATE shows the link up while down";
  env.set_mirror_link(true);
  env.run(3);

  // refusals in SYNC
  if (!(result = taken(env, mreg::kCtrl, mreg::kEn, "EN with the link up")).empty()) return result;
  if (!(result = taken(env, mreg::kCtrl, mreg::kEn, "EN in SYNC")).empty()) return result;
  if (!(result = refused(env, mreg::kCmd, mreg::kResume, "RESUME in SYNC")).empty()) return result;
  if (!(result = refused(env, mreg::kBase, 1, "MIRROR_BASE in SYNC")).empty()) return result;
  if (!(result = refused(env, mreg::kTimeout, 1, "MIRROR_TIMEOUT in SYNC")).empty()) return result;
  if (env.mirror_read(mreg::kCtrl) != mreg::kEn) return "MIRROR_CTRL does not read EN in SYNC";

  // with a link burst outstanding in OFF
  env.link->hang(0, env.cycle());
  Sent hung = send(env, 0, 0, 0x300, random_bytes(env.random, 64));
  if (!wait_left(rig, hung)) return stuck(env, "write never left the check");
  if (!(result = taken(env, mreg::kCtrl, 0, "EN 0 in SYNC")).empty()) return result;
  if (!(result = refused(env, mreg::kBase, 0x5A5, "MIRROR_BASE with a link burst outstanding")).empty()) return result;
  if (!(result = refused(env, mreg::kTimeout, 2000, "MIRROR_TIMEOUT with a link burst outstanding")).empty())
    return result;
  if (!(result = refused(env, mreg::kCtrl, mreg::kEn, "EN with a link burst outstanding")).empty()) return result;
  env.link->release(0);

  if (!(result = answered(rig, hung, Resp::okay, "mirrored write completed in OFF")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 2000)) return stuck(env, "ports not idle");
  if (!(result = taken(env, mreg::kTimeout, 2000, "MIRROR_TIMEOUT in OFF when idle")).empty()) return result;

  // status, W1C and the interrupt; the W1C of LINK_DOWN lands in the break cycle and loses
  env.mirror_write(mreg::kIrqEnable, mreg::kLinkDown);
  if (!(result = taken(env, mreg::kCtrl, mreg::kEn, "EN")).empty()) return result;
  env.run(2);
  if (env.mirror_irq()) return "mirror_irq high with MIRROR_STATUS clear";
  env.set_mirror_link(false);
  const uint64_t fall = env.cycle();
  access_at(env, fall + 1, mreg::kStatus, true, mreg::kLinkDown);
  env.set_mirror_link(true);
  env.run(2);
  if (view(rig).breaks().empty() || view(rig).breaks().back().cycle != fall + 1)
    return "the break was not in cycle " + std::to_string(fall + 1);
  const uint32_t status = env.mirror_read(mreg::kStatus);
  if (status != mreg::kLinkDown) return "MIRROR_STATUS reads " + hex(status) + " after a W1C in the break cycle";
  if (!env.mirror_irq()) return "mirror_irq low with LINK_DOWN and its enable set";
  if (env.mirror_read(mreg::kCtrl) != mreg::kEn) return "MIRROR_CTRL does not read EN in BROKEN";
  if (!(result = taken(env, mreg::kStatus, mreg::kLinkErr | mreg::kTimeoutBit, "W1C of clear bits")).empty())
    return result;
  if (env.mirror_read(mreg::kStatus) != mreg::kLinkDown) return "W1C of other bits cleared LINK_DOWN";
  env.mirror_write(mreg::kStatus, mreg::kLinkDown);
  env.run(2);
  if (env.mirror_irq()) return "mirror_irq high after the W1C";
  if (env.mirror_read(mreg::kStatus) != 0) return "LINK_DOWN not cleared by W1C";

  // BROKEN left by EN 0, and SYNC entered again by EN
  if (!(result = taken(env, mreg::kCtrl, 0, "EN 0 in BROKEN")).empty()) return result;
  if (env.mirror_read(mreg::kCtrl) != 0) return "MIRROR_CTRL reads EN in OFF";
  if (!(result = taken(env, mreg::kCtrl, mreg::kEn, "EN after BROKEN")).empty()) return result;

  // RESUME, EN 1 and EN 0 in a break cycle
  const uint16_t commands[] = {mreg::kCmd, mreg::kCtrl, mreg::kCtrl};
  const uint32_t values[] = {mreg::kResume, mreg::kEn, 0};
  for (int index = 0; index < 3; ++index) {
    Sent hung_write;
    if (index == 2) {
      env.link->hang(0, env.cycle());
      hung_write = send(env, 0, 0, 0x700, random_bytes(env.random, 64));
      if (!wait_left(rig, hung_write)) return stuck(env, "write never left the check");
    }
    env.set_mirror_link(false);
    const uint64_t down = env.cycle();
    ApbOpPtr op = access_at(env, down + 1, commands[index], true, values[index]);
    env.set_mirror_link(true);
    env.run(2);
    if (view(rig).breaks().empty() || view(rig).breaks().back().cycle != down + 1)
      return "no break in cycle " + std::to_string(down + 1);
    if (op->slverr != (index == 0))
      return std::string("write ") + std::to_string(index) + " in the break cycle " +
             (op->slverr ? "refused" : "taken");
    const MirrorState expected = index == 2 ? MirrorState::off : MirrorState::broken;
    if (view(rig).state() != expected)
      return std::string("state after a write in the break cycle is not ") + model::state_name(expected);
    if (index == 2) {
      const model::MirrorBreak& last = view(rig).breaks().back();
      if (!last.en_cleared || last.failed != 1 || last.causes != mreg::kLinkDown)
        return "EN 0 in the break cycle: the break did not fail the waiting write with LINK_DOWN";
      env.link->release(0);

      if (!(result = answered(rig, hung_write, Resp::slverr, "write failed by the break")).empty()) return result;
    }
    if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
    if ((env.mirror_read(mreg::kStatus) & mreg::kLinkDown) == 0) return "LINK_DOWN not set by the break";
    env.mirror_write(mreg::kStatus, mreg::kStatusMask);
    if (!(result = taken(env, index == 2 ? mreg::kCtrl : mreg::kCmd, index == 2 ? mreg::kEn : mreg::kResume,
                         "SYNC entered again"))
             .empty())
      return result;
  }
  return close(rig, MirrorState::sync);
}

}  // namespace

const std::vector<TestEntry>& mirror_tests() {
  static const std::vector<TestEntry> tests = {
      {"mirror_plain_and_mirrored", test_mirror_plain_and_mirrored},
      {"mirror_flush_record", test_mirror_flush_record},
      {"mirror_overlap_hold", test_mirror_overlap_hold},
      {"mirror_overlap_back_to_back", test_mirror_overlap_back_to_back},
      {"mirror_link_slverr", test_mirror_link_slverr},
      {"mirror_link_down_midburst", test_mirror_link_down_midburst},
      {"mirror_hang_timeout", test_mirror_hang_timeout},
      {"mirror_hang_en_cleared", test_mirror_hang_en_cleared},
      {"mirror_break_cycle_b", test_mirror_break_cycle_b},
      {"mirror_resume_refused", test_mirror_resume_refused},
      {"mirror_broken_then_resume", test_mirror_broken_then_resume},
      {"mirror_en_unmirrored_outstanding", test_mirror_en_unmirrored_outstanding},
      {"mirror_fabric_error", test_mirror_fabric_error},
      {"mirror_registers", test_mirror_registers},
  };
  return tests;
}

}  // namespace gdv
