#include <cstdio>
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

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// The model's timing checks assume the link's readies high, so a test that holds them low turns the checks off.
struct Rig {
  explicit Rig(TestRun& run, bool strict)
      : model(model::make_mirror_model()),
        env(run.seed, run.argc, run.argv),
        board(env.fabric->image(), env.link->image(), *model) {
    model->set_strict_timing(strict);
    env.attach_model(model.get());
    env.attach_model(&board);
  }

  std::unique_ptr<MirrorModel> model;
  Env env;
  MirrorScoreboard board;
};

MirrorModel& view(Rig& rig) {
  rig.model->settle(rig.env.cycle());
  return *rig.model;
}

std::string bring_up(Rig& rig, uint32_t base, uint32_t timeout) {
  Env& env = rig.env;
  env.start();
  for (int host = 0; host < kHosts; ++host) {
    map_windows(env, host, 4);
    for (int group = 0; group < kGroups; ++group) env.setup_group(host, group, 0);
  }
  env.link->expected_base = base;
  env.mirror_write(mreg::kBase, base);
  env.mirror_write(mreg::kTimeout, timeout);
  env.mirror_write(mreg::kCtrl, mreg::kEn);
  if (!env.error().empty()) return env.error();
  env.run(2);
  if (view(rig).state() != MirrorState::sync) return "EN with the link up did not enter SYNC";
  return {};
}

ApbOpPtr access(Env& env, uint16_t addr, uint32_t data) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->write = true;
  op->wdata = data;
  op->strb = 0xF;
  env.mirror_apb->submit(op);
  if (!env.run_until([&] { return op->done; }, 1000) && env.error().empty())
    env.fail("mirror APB write to " + hex(addr) + " never completed");
  return op;
}

std::string expect_write(Env& env, uint16_t addr, uint32_t data, bool slverr, const char* what) {
  ApbOpPtr op = access(env, addr, data);
  if (!env.error().empty()) return env.error();
  if (op->slverr == slverr) return {};
  return std::string(what) + (slverr ? " taken without PSLVERR" : " refused with PSLVERR");
}

struct Sent {
  OpPtr op;
  int host = 0;
  uint64_t memory = 0;
  std::vector<uint8_t> data;
};

Sent send(Env& env, int host, int window, uint64_t offset, size_t bytes, uint32_t id) {
  Sent sent;
  sent.data = random_bytes(env.random, bytes);
  sent.op = env.host_write(host, id, window_base(host, window) + offset, sent.data);
  sent.host = host;
  sent.memory = window_xlat(host, window) + offset;
  return sent;
}

const MirrorWrite* find(Rig& rig, const Sent& sent) {
  if (!sent.op || !sent.op->accepted) return nullptr;
  const MirrorWrite* write = view(rig).latest_write(sent.memory & ~uint64_t{63}, static_cast<uint32_t>(sent.host));
  return write && write->bridge_aw > sent.op->accept_cycle ? write : nullptr;
}

// the host's B is posted, so a write is done once the engine has answered it to the bridge
std::string answered(Rig& rig, const std::vector<Sent>& writes, Resp expected, const char* what,
                     uint64_t timeout = 20000) {
  for (const Sent& sent : writes) {
    const MirrorWrite* write = nullptr;
    if (!rig.env.run_until(
            [&] {
              write = find(rig, sent);
              return write && write->bridge_b != kNone;
            },
            timeout)) {
      if (!rig.env.error().empty()) return rig.env.error();
      return std::string(what) + " to " + hex(sent.memory) + " not answered to the bridge";
    }
    if (write->bridge_resp != expected)
      return std::string(what) + " to " + hex(sent.memory) + " answered " + model::resp_name(write->bridge_resp) +
             ", expected " + model::resp_name(expected);
  }
  return {};
}

std::string in_image(const PersistImage& image, const char* name, const Sent& sent) {
  for (size_t byte = 0; byte < sent.data.size(); ++byte) {
    uint8_t value = 0;
    if (!image.read(sent.memory + byte, &value, nullptr))
      return std::string(name) + " lacks byte " + hex(sent.memory + byte);
    if (value != sent.data[byte])
      return std::string(name) + " holds " + hex(value) + " at " + hex(sent.memory + byte);
  }
  return {};
}

std::string in_both_images(Rig& rig, const std::vector<Sent>& writes) {
  for (const Sent& sent : writes) {
    std::string result = in_image(rig.env.fabric->image(), "local image", sent);
    if (result.empty()) result = in_image(rig.env.partner_image(), "partner image", sent);
    if (!result.empty()) return result;
  }
  return {};
}

size_t bridge_beats(Rig& rig) {
  size_t beats = 0;
  for (const MirrorWrite& write : view(rig).writes()) beats += write.beats.size();
  return beats;
}

size_t left_check(Rig& rig) {
  size_t count = 0;
  for (const MirrorWrite& write : view(rig).writes()) count += write.leave != kNone;
  return count;
}

std::string close(Rig& rig, MirrorState state) {
  Env& env = rig.env;
  if (!env.run_until([&] { return env.idle(); }, 30000)) return stuck(env, "ports not idle at the end");
  const uint32_t value = env.mirror_read(mreg::kState);
  if (!env.error().empty()) return env.error();
  if ((value & 3) != uint32_t(state)) return "MIRROR_STATE reads " + hex(value) + " at the end";
  if ((value >> mreg::kOutstandingShift) & mreg::kCountMask || (value >> mreg::kOwedShift) & mreg::kCountMask)
    return "MIRROR_STATE reads " + hex(value) + " with the ports idle";
  view(rig).check_images(env.fabric->image(), env.partner_image(), env.cycle() - 1);
  return finish(env);
}

// link W held low, then link AW held low
std::string test_mirror_link_stalls(TestRun& run) {
  Rig rig(run, false);
  Env& env = rig.env;
  std::string result = bring_up(rig, 0x2B6, mreg::kTimeoutReset);
  if (!result.empty()) return result;

  // w stalled: eight writes of four beats are twice the buffer
  env.link->w_ready = 0.0;
  std::vector<Sent> writes;
  for (int chunk = 0; chunk < 8; ++chunk)
    writes.push_back(send(env, chunk % 2, 0, 0x1000 + 0x100 * chunk, 256, static_cast<uint32_t>(chunk % 4)));
  env.run(400);
  const size_t stalled = bridge_beats(rig);
  env.run(200);
  if (!env.error().empty()) return env.error();
  if (bridge_beats(rig) != stalled || stalled != 16)
    return "the bridge's W stopped at " + std::to_string(bridge_beats(rig)) +
           " beats with link W held low, expected the 16 of the link buffer";
  if (env.link->w_beats() != 0) return "link W beats taken while WREADY was low";
  env.link->w_ready = 1.0;
  if (!(result = answered(rig, writes, Resp::okay, "write behind a stalled link W")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "ports not idle after the W stall");
  if (!(result = in_both_images(rig, writes)).empty()) return result;
  run.figures.push_back("bridge W stopped at " + std::to_string(stalled) + " of 32 beats with link W held");

  // aw stalled: no write can leave once the link AW queue is full
  env.link->aw_ready = 0.0;
  const size_t before = left_check(rig);
  writes.clear();
  for (int chunk = 0; chunk < 12; ++chunk)
    writes.push_back(send(env, 2 + chunk % 2, 1, 0x2000 + 0x100 * chunk, 128, static_cast<uint32_t>(chunk % 4)));
  env.run(600);
  if (!env.error().empty()) return env.error();
  const size_t left = left_check(rig) - before;
  if (left >= writes.size()) return "every write left the check with link AW held low";
  if (env.link->bursts() != 8) return "link AW taken while AWREADY was low";
  env.link->aw_ready = 1.0;
  if (!(result = answered(rig, writes, Resp::okay, "write behind a stalled link AW")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "ports not idle after the AW stall");
  if (!(result = in_both_images(rig, writes)).empty()) return result;
  run.figures.push_back(std::to_string(left) + " of 12 writes left the check with link AW held");
  return close(rig, MirrorState::sync);
}

// the link seen down in the expiry cycle of a hung write, then RESUME with the link down and EN 0 in OFF
std::string test_mirror_break_causes(TestRun& run) {
  Rig rig(run, true);
  Env& env = rig.env;
  const uint32_t timeout = 800;
  std::string result = bring_up(rig, 0x0C3, timeout);
  if (!result.empty()) return result;
  env.scoreboard.persistent_errors_expected = true;

  env.link->hang(0, env.cycle());
  Sent hung = send(env, 0, 2, 0x500, 256, 1);
  if (!env.run_until(
          [&] {
            const MirrorWrite* write = find(rig, hung);
            return write && write->leave != kNone;
          },
          5000))
    return stuck(env, "the write never left the check");
  const uint64_t expiry = view(rig).expiry_due(0);
  if (expiry == kNone) return "the model gives no expiry for the hung write";
  while (env.cycle() + 1 < expiry && env.error().empty()) env.step();
  env.set_mirror_link(false);
  if (!(result = answered(rig, {hung}, Resp::slverr, "hung write")).empty()) return result;
  env.run(20);
  const std::vector<model::MirrorBreak>& breaks = view(rig).breaks();
  if (breaks.size() != 1 || breaks[0].cycle != expiry || breaks[0].causes != (mreg::kTimeoutBit | mreg::kLinkDown))
    return "no break on TIMEOUT and LINK_DOWN in the expiry cycle " + std::to_string(expiry);
  const uint32_t status = env.mirror_read(mreg::kStatus);
  if (status != (mreg::kTimeoutBit | mreg::kLinkDown | mreg::kMissedBit))
    return "MIRROR_STATUS reads " + hex(status) + " after a break on two causes";

  // refused while the link is down, taken once it is up and the owed B is back
  if (!(result = expect_write(env, mreg::kCmd, mreg::kResume, true, "RESUME with the link down")).empty())
    return result;
  env.link->release(0);
  env.set_mirror_link(true);
  if (!env.run_until([&] { return env.idle(); }, 10000)) return stuck(env, "owed link B never returned");
  env.run(4);
  if (!(result = expect_write(env, mreg::kCmd, mreg::kResume, false, "RESUME after the link came up")).empty())
    return result;
  Sent after = send(env, 1, 2, 0x600, 256, 2);
  if (!(result = answered(rig, {after}, Resp::okay, "write after RESUME")).empty()) return result;
  if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, "ports not idle");
  if (!(result = in_both_images(rig, {after})).empty()) return result;
  run.figures.push_back("break on TIMEOUT and LINK_DOWN in cycle " + std::to_string(expiry));

  // EN 0 twice: the second one in OFF
  if (!(result = expect_write(env, mreg::kCtrl, 0, false, "EN 0 in SYNC")).empty()) return result;
  if (!(result = expect_write(env, mreg::kCtrl, 0, false, "EN 0 in OFF")).empty()) return result;
  env.run(2);
  if (view(rig).state() != MirrorState::off) return "EN 0 did not leave the engine in OFF";
  if (env.mirror_read(mreg::kCtrl) != 0) return "MIRROR_CTRL reads EN in OFF";
  Sent plain = send(env, 2, 2, 0x700, 128, 3);
  if (!(result = answered(rig, {plain}, Resp::okay, "write in OFF")).empty()) return result;
  const MirrorWrite* write = find(rig, plain);
  if (!write || write->treatment != Treatment::plain) return "write in OFF not plain";
  return close(rig, MirrorState::off);
}

}  // namespace

const std::vector<TestEntry>& mirror_cover_tests() {
  static const std::vector<TestEntry> tests = {
      {"mirror_link_stalls", test_mirror_link_stalls},
      {"mirror_break_causes", test_mirror_break_causes},
  };
  return tests;
}

}  // namespace gdv
