#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "gdv_model_mirror.h"

namespace {

using gdv::Resp;
using gdv::model::MirrorModel;
using gdv::model::MirrorState;
namespace mreg = gdv::model::mirror_reg;

constexpr uint64_t kNone = gdv::model::kNoCycle;

// observer order within a cycle
enum Rank {
  kRankBridgeAw = 10,
  kRankBridgeW,
  kRankBridgeB,
  kRankFabricAw = 20,
  kRankFabricW,
  kRankFabricB,
  kRankLinkUp = 40,
  kRankApb,
  kRankLinkAw,
  kRankLinkW,
  kRankLinkB,
  kRankIrq,
};

// one write as it crosses the engine, every cycle that of a handshake
struct Plan {
  uint32_t id = 0;
  uint64_t addr = 0;
  int beats = 1;
  bool persistent = true;
  uint8_t seed = 1;
  uint64_t aw = 0;
  uint64_t leave = 0;
  uint64_t link_aw = kNone;
  uint64_t fabric_b = kNone;
  Resp fabric_resp = Resp::okay;
  uint64_t link_b = kNone;
  Resp link_resp = Resp::okay;
  uint64_t bridge_b = kNone;
  Resp bridge_resp = Resp::okay;
};

std::array<uint8_t, 64> beat_data(uint8_t seed, int beat) {
  std::array<uint8_t, 64> data{};
  for (int byte = 0; byte < 64; ++byte) data[byte] = static_cast<uint8_t>(seed * 31 + beat * 17 + byte);
  return data;
}

class Bench {
 public:
  Bench() {
    model.set_strict_timing(true);
    gdv::ResetEvent event;
    event.asserted = true;
    model.on_reset(event);
    event.cycle = 4;
    event.asserted = false;
    model.on_reset(event);
  }

  void at(uint64_t cycle, int rank, std::function<void()> call) {
    events_.push_back({cycle, rank, events_.size(), std::move(call)});
  }

  void write(const Plan& plan) {
    const uint64_t base = base_;
    at(plan.aw, kRankBridgeAw, [this, plan] {
      gdv::AddrEvent event = address(plan.aw, plan, plan.addr, bridge_serial_[0]++);
      model.on_bmem_aw(event);
    });
    for (int beat = 0; beat < plan.beats; ++beat) {
      at(plan.leave + beat, kRankBridgeW, [this, plan, beat] { model.on_bmem_w(w(plan, beat, plan.leave + beat)); });
      at(plan.leave + 1 + beat, kRankFabricW,
         [this, plan, beat] { model.on_mem_w(w(plan, beat, plan.leave + 1 + beat)); });
    }
    at(plan.leave + 1, kRankFabricAw,
       [this, plan] { model.on_mem_aw(address(plan.leave + 1, plan, plan.addr, fabric_serial_++)); });
    if (plan.link_aw != kNone) {
      at(plan.link_aw, kRankLinkAw, [this, plan, base] {
        model.on_link_aw(address(plan.link_aw, plan, (base << 52) | plan.addr, link_serial_++));
      });
      for (int beat = 0; beat < plan.beats; ++beat)
        at(plan.link_aw + beat, kRankLinkW,
           [this, plan, beat] { model.on_link_w(w(plan, beat, plan.link_aw + beat)); });
    }
    if (plan.fabric_b != kNone)
      at(plan.fabric_b, kRankFabricB, [this, plan] { model.on_mem_b(b(plan.fabric_b, plan.id, plan.fabric_resp)); });
    if (plan.link_b != kNone)
      at(plan.link_b, kRankLinkB, [this, plan] { model.on_link_b(b(plan.link_b, plan.id, plan.link_resp)); });
    if (plan.bridge_b != kNone)
      at(plan.bridge_b, kRankBridgeB, [this, plan] { model.on_bmem_b(b(plan.bridge_b, plan.id, plan.bridge_resp)); });
  }

  // a link B of a burst the model already counts as owed
  void link_b(uint64_t cycle, uint32_t id, Resp resp) {
    at(cycle, kRankLinkB, [this, cycle, id, resp] { model.on_link_b(b(cycle, id, resp)); });
  }

  void apb(uint64_t cycle, uint16_t addr, bool write, uint32_t data, bool slverr = false, uint8_t strb = 0xF) {
    at(cycle, kRankApb, [this, cycle, addr, write, data, slverr, strb] {
      gdv::ApbEvent event;
      event.cycle = cycle;
      event.addr = addr;
      event.write = write;
      event.strb = write ? strb : 0;
      (write ? event.wdata : event.rdata) = data;
      event.slverr = slverr;
      model.on_mirror_apb(event);
    });
  }
  void reg_write(uint64_t cycle, uint16_t addr, uint32_t data, bool slverr = false) {
    apb(cycle, addr, true, data, slverr);
  }
  void reg_read(uint64_t cycle, uint16_t addr, uint32_t data) { apb(cycle, addr, false, data); }

  // MIRROR_BASE for the link addresses of writes planned from now on
  void base(uint32_t value) { base_ = value; }

  void link_level(uint64_t cycle, bool up) {
    at(cycle, kRankLinkUp, [this, cycle, up] { model.on_mirror_link_up(level(cycle, up)); });
  }
  void irq(uint64_t cycle, bool high) {
    at(cycle, kRankIrq, [this, cycle, high] { model.on_mirror_irq(level(cycle, high)); });
  }

  void run(uint64_t end) {
    std::stable_sort(events_.begin(), events_.end(), [](const Event& left, const Event& right) {
      return left.cycle != right.cycle ? left.cycle < right.cycle : left.rank < right.rank;
    });
    for (Event& event : events_) event.call();
    events_.clear();
    model.on_end(end);
  }

  MirrorModel model;

 private:
  struct Event {
    uint64_t cycle;
    int rank;
    size_t order;
    std::function<void()> call;
  };

  gdv::AddrEvent address(uint64_t cycle, const Plan& plan, uint64_t addr, uint64_t serial) const {
    gdv::AddrEvent event;
    event.cycle = cycle;
    event.serial = serial;
    event.id = plan.id;
    event.addr = addr;
    event.len = static_cast<uint8_t>(plan.beats - 1);
    event.size = 6;
    event.burst = 1;
    event.user = plan.persistent ? 1 : 0;
    return event;
  }
  static gdv::MemWEvent w(const Plan& plan, int beat, uint64_t cycle) {
    gdv::MemWEvent event;
    event.cycle = cycle;
    event.data = beat_data(plan.seed, beat);
    event.strb = ~uint64_t{0};
    event.last = beat == plan.beats - 1;
    return event;
  }
  static gdv::BEvent b(uint64_t cycle, uint32_t id, Resp resp) {
    gdv::BEvent event;
    event.cycle = cycle;
    event.id = id;
    event.resp = resp;
    return event;
  }
  static gdv::LevelEvent level(uint64_t cycle, bool value) {
    gdv::LevelEvent event;
    event.cycle = cycle;
    event.level = value;
    return event;
  }

  std::vector<Event> events_;
  uint64_t bridge_serial_[3] = {};
  uint64_t fabric_serial_ = 0;
  uint64_t link_serial_ = 0;
  uint32_t base_ = 0;
};

// a write through the engine without holds: stage 2 two cycles after the bridge AW, later B plus two
Plan plain(uint32_t id, uint64_t addr, uint64_t aw, uint64_t fabric_b, uint8_t seed = 1) {
  Plan plan;
  plan.id = id;
  plan.addr = addr;
  plan.aw = aw;
  plan.leave = aw + 2;
  plan.fabric_b = fabric_b;
  plan.bridge_b = fabric_b + 2;
  plan.seed = seed;
  return plan;
}

Plan mirrored(uint32_t id, uint64_t addr, uint64_t aw, uint64_t fabric_b, uint64_t link_b, uint8_t seed = 1) {
  Plan plan = plain(id, addr, aw, fabric_b, seed);
  plan.link_aw = plan.leave + 1;
  plan.link_b = link_b;
  plan.bridge_b = std::max(fabric_b, link_b) + 2;
  return plan;
}

uint32_t state_word(MirrorState state, bool link_up, uint32_t outstanding, uint32_t owed) {
  return uint32_t(state) | uint32_t(link_up) << mreg::kLinkUpShift | outstanding << mreg::kOutstandingShift |
         owed << mreg::kOwedShift;
}

// a case passes when the model finds a mismatch exactly when one is expected and its extra check holds
struct Case {
  const char* name;
  bool expect_mismatch;
  std::function<void(Bench&)> body;
  std::function<std::string(const MirrorModel&)> check;
};

std::string expect(bool condition, const std::string& what) { return condition ? std::string() : what; }

// treatment at exit: EN lands in the cycle the first write leaves
void treatment_at_exit(Bench& bench, bool first_on_link) {
  bench.reg_write(12, mreg::kCtrl, mreg::kEn);
  Plan first = plain(0, 0x1000, 10, 40);
  if (first_on_link) first.link_aw = 13;
  bench.write(first);
  bench.write(mirrored(1, 0x2000, 11, 41, 45, 2));
  bench.run(60);
}

// two writes of ID 0 waiting for link B; the first one's B is matched in the break cycle
void break_with_b(Bench& bench, bool timeout, Resp first_bridge_resp) {
  const uint64_t break_cycle = 33;
  if (timeout) bench.reg_write(6, mreg::kTimeout, 20);
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  Plan first = mirrored(0, 0x1000, 10, 20, break_cycle - 1, 1);
  first.bridge_b = break_cycle + 2;
  first.bridge_resp = first_bridge_resp;
  Plan second = mirrored(0, 0x1040, 11, 21, kNone, 2);
  second.bridge_b = break_cycle + 3;
  second.bridge_resp = Resp::slverr;
  bench.write(first);
  bench.write(second);
  if (!timeout) {
    bench.link_level(break_cycle - 1, false);
    bench.link_level(50, true);
  }
  bench.reg_read(40, mreg::kState, state_word(MirrorState::broken, timeout, 1, 1));
  bench.reg_write(45, mreg::kCmd, mreg::kResume, true);
  bench.link_b(60, 0, timeout ? Resp::okay : Resp::slverr);
  bench.reg_read(70, mreg::kState, state_word(MirrorState::broken, true, 0, 0));
  bench.reg_read(71, mreg::kStatus, (timeout ? mreg::kTimeoutBit : mreg::kLinkDown) | mreg::kMissedBit);
  bench.reg_read(72, mreg::kMissed, 1);
  bench.reg_write(74, mreg::kCmd, mreg::kResume);
  bench.write(mirrored(1, 0x2000, 80, 100, 101, 3));
  bench.reg_read(120, mreg::kState, state_word(MirrorState::sync, true, 0, 0));
  bench.run(130);
}

std::string break_with_b_check(const MirrorModel& model, bool timeout) {
  if (model.breaks().size() != 1) return "expected one break, model has " + std::to_string(model.breaks().size());
  const gdv::model::MirrorBreak& found = model.breaks().front();
  std::string result = expect(found.cycle == 33, "break in cycle " + std::to_string(found.cycle));
  if (result.empty()) result = expect(found.matched[0], "the link B was not matched in the break cycle");
  if (result.empty()) result = expect(found.failed == 1, "break failed " + std::to_string(found.failed) + " writes");
  if (result.empty() && timeout)
    result = expect(model.expiries().size() == 1 && model.expiries().front().matched, "expiry not seen with its B");
  if (result.empty()) result = expect(model.stats().link_b_dropped == 1, "owed B not dropped");
  return result;
}

// a timeout after EN was cleared
void timeout_off(Bench& bench) {
  bench.reg_write(6, mreg::kTimeout, 20);
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  Plan first = mirrored(0, 0x1000, 10, 20, kNone);
  first.bridge_b = 35;
  first.bridge_resp = Resp::slverr;
  bench.write(first);
  bench.reg_write(15, mreg::kCtrl, 0);
  bench.reg_read(30, mreg::kState, state_word(MirrorState::off, true, 1, 0));
  bench.reg_read(40, mreg::kStatus, mreg::kStaleTimeout | mreg::kMissedBit);
  bench.reg_write(41, mreg::kCtrl, mreg::kEn, true);
  bench.reg_write(42, mreg::kTimeout, 30, true);
  bench.link_b(50, 0, Resp::okay);
  bench.reg_write(55, mreg::kCtrl, mreg::kEn);
  bench.reg_read(60, mreg::kCtrl, mreg::kEn);
  bench.run(70);
}

// every refusal rule of MIRROR_CTRL, MIRROR_CMD and the configuration
void refusals(Bench& bench) {
  bench.reg_write(6, mreg::kCmd, mreg::kResume, true);
  bench.reg_write(7, mreg::kCmd, 0);
  bench.apb(8, mreg::kCtrl, true, mreg::kEn, true, 0x7);
  bench.reg_write(9, 0x05, 1, true);
  bench.reg_write(10, 0x28, 1, true);
  bench.reg_write(11, mreg::kId, 1);
  bench.reg_write(12, mreg::kBase, 0x123);
  bench.reg_read(14, mreg::kBase, 0x123);
  bench.reg_write(15, mreg::kCtrl, mreg::kEn);
  bench.reg_write(16, mreg::kCtrl, mreg::kEn);
  bench.reg_write(17, mreg::kCmd, mreg::kResume, true);
  bench.reg_write(18, mreg::kBase, 0x7, true);
  bench.reg_write(19, mreg::kTimeout, 0x7, true);
  bench.base(0x123);
  Plan write = mirrored(0, 0x1000, 20, 40, 60);
  bench.write(write);
  bench.reg_write(30, mreg::kCtrl, 0);
  bench.reg_write(35, mreg::kTimeout, 0x40, true);
  bench.reg_write(36, mreg::kCtrl, mreg::kEn, true);
  bench.reg_read(38, mreg::kCtrl, 0);
  bench.link_level(64, false);
  bench.reg_write(66, mreg::kCtrl, mreg::kEn, true);
  bench.link_level(70, true);
  bench.reg_write(72, mreg::kTimeout, 0x40);
  bench.reg_read(74, mreg::kTimeout, 0x40);
  bench.reg_read(75, mreg::kMissed, 0);
  bench.reg_read(76, 0x08, 0);
  bench.apb(77, 0x02, false, 0, true);
  bench.run(90);
}

// one link burst outstanding whose B is handshaken in the cycle before EN, so either outcome is right
void en_at_boundary(Bench& bench, bool refused) {
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  bench.write(mirrored(0, 0x1000, 10, 20, 40));
  bench.reg_write(25, mreg::kCtrl, 0);
  bench.reg_write(41, mreg::kCtrl, mreg::kEn, refused);
  bench.run(60);
}

// a break in the cycle of an EN 0 write and of a RESUME
void break_cycle_writes(Bench& bench, bool clear_en) {
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  Plan write = mirrored(0, 0x1000, 10, 20, kNone);
  write.bridge_b = 32;
  write.bridge_resp = Resp::slverr;
  bench.write(write);
  bench.link_level(29, false);
  if (clear_en) {
    bench.reg_write(30, mreg::kCtrl, 0);
  } else {
    bench.reg_write(30, mreg::kCmd, mreg::kResume, true);
  }
  // a write leaving in the break cycle is broken
  Plan late = plain(1, 0x2000, 28, 40, 2);
  late.bridge_resp = Resp::slverr;
  bench.write(late);
  bench.link_b(45, 0, Resp::slverr);
  bench.reg_read(50, mreg::kState, state_word(clear_en ? MirrorState::off : MirrorState::broken, false, 0, 0));
  bench.reg_read(51, mreg::kStatus, mreg::kLinkDown | mreg::kMissedBit);
  bench.reg_read(52, mreg::kMissed, 2);
  bench.run(60);
}

// A of ID 0 and B of ID 1 to one block, B accepted the cycle after A
void overlap(Bench& bench, uint64_t second_leave, uint32_t held) {
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  bench.write(mirrored(0, 0x4000, 10, 30, 32, 1));
  Plan second = mirrored(1, 0x4040, 11, 0, 0, 2);
  second.leave = second_leave;
  second.link_aw = second_leave + 1;
  second.fabric_b = second_leave + 20;
  second.link_b = second_leave + 22;
  second.bridge_b = second_leave + 24;
  bench.write(second);
  bench.reg_read(second_leave + 30, mreg::kHeld, held);
  bench.run(second_leave + 40);
}

// the other ID's write freed in the stage 1 compare cycle (free_at 24) or in the first stage 2 cycle (25)
void free_in_compare(Bench& bench, uint64_t free_at, uint64_t second_leave, uint32_t held) {
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  Plan first = mirrored(0, 0x4000, 10, free_at - 4, free_at - 3, 1);
  first.bridge_b = free_at;
  bench.write(first);
  Plan second = mirrored(1, 0x4080, 23, 0, 0, 2);
  second.leave = second_leave;
  second.link_aw = second_leave + 1;
  second.fabric_b = second_leave + 10;
  second.link_b = second_leave + 11;
  second.bridge_b = second_leave + 13;
  bench.write(second);
  bench.reg_read(60, mreg::kHeld, held);
  bench.run(70);
}

// an unmirrored persistent write outstanding when EN is set
void en_with_plain_outstanding(Bench& bench, uint64_t second_leave) {
  bench.write(plain(0, 0x4000, 10, 60, 1));
  bench.reg_write(20, mreg::kCtrl, mreg::kEn);
  Plan second = mirrored(1, 0x4000, 25, 0, 0, 2);
  second.leave = second_leave;
  second.link_aw = second_leave + 1;
  second.fabric_b = second_leave + 10;
  second.link_b = second_leave + 12;
  second.bridge_b = second_leave + 14;
  bench.write(second);
  bench.run(second_leave + 30);
}

// a write broken by a link-down break whose fabric B comes after RESUME
void broken_then_resume(Bench& bench, Resp bridge_resp) {
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  bench.link_level(19, false);
  bench.link_level(30, true);
  Plan write = plain(0, 0x1000, 25, 70);
  write.bridge_resp = bridge_resp;
  bench.write(write);
  bench.reg_write(40, mreg::kCmd, mreg::kResume);
  bench.reg_read(45, mreg::kCtrl, mreg::kEn);
  bench.reg_read(80, mreg::kMissed, 1);
  bench.run(90);
}

// a mirrored write of two beats, then images with one fault: 1 partner byte, 2 local byte, 3 partner absent at a
// snapshot taken after the link B (late) or before it
void copies(Bench& bench, int fault, bool late) {
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  Plan write = mirrored(2, 0x8000, 10, 30, 40, 7);
  write.beats = 2;
  write.link_aw = 13;
  bench.write(write);
  gdv::PersistImage local;
  gdv::PersistImage partner;
  for (int beat = 0; beat < 2; ++beat) {
    const auto data = beat_data(7, beat);
    for (int byte = 0; byte < 64; ++byte) {
      local.write(0x8000 + 64 * beat + byte, data[byte], 0);
      partner.write(0x8000 + 64 * beat + byte, data[byte], 0);
    }
  }
  if (fault == 1) partner.write(0x8041, 0x00, 0);
  if (fault == 2) local.write(0x8002, 0x00, 0);
  if (fault == 3) {
    gdv::PersistImage empty;
    const uint64_t cycle = late ? 41 : 39;
    bench.at(cycle, 50, [&bench, &local, &empty, cycle] {
      gdv::SnapshotEvent event;
      event.cycle = cycle;
      event.image = &local;
      event.partner = &empty;
      bench.model.on_snapshot(event);
    });
    bench.run(60);
    return;
  }
  bench.run(60);
  bench.model.check_images(local, partner, 60);
}

// the interrupt follows status and enable a cycle later
void interrupt(Bench& bench, uint64_t rise) {
  bench.reg_write(6, mreg::kIrqEnable, mreg::kLinkDown);
  bench.reg_write(8, mreg::kCtrl, mreg::kEn);
  bench.link_level(19, false);
  bench.reg_write(20, mreg::kStatus, mreg::kLinkDown);
  bench.irq(rise, true);
  bench.link_level(25, true);
  bench.reg_read(28, mreg::kStatus, mreg::kLinkDown);
  bench.reg_write(30, mreg::kStatus, mreg::kLinkDown);
  bench.irq(32, false);
  bench.reg_read(33, mreg::kIrqEnable, mreg::kLinkDown);
  bench.run(40);
}

std::vector<Case> cases() {
  std::vector<Case> list;

  list.push_back({"plain write in OFF", false,
                  [](Bench& b) {
                    b.write(plain(0, 0x1000, 10, 40));
                    b.run(50);
                  },
                  nullptr});
  list.push_back({"plain write answered with an error the fabric did not give", true,
                  [](Bench& b) {
                    Plan write = plain(0, 0x1000, 10, 40);
                    write.bridge_resp = Resp::slverr;
                    b.write(write);
                    b.run(50);
                  },
                  nullptr});
  list.push_back({"reset values", false,
                  [](Bench& b) {
                    b.reg_read(6, mreg::kId, mreg::kBlockId);
                    b.reg_read(7, mreg::kCtrl, 0);
                    b.reg_read(8, mreg::kCmd, 0);
                    b.reg_read(9, mreg::kStatus, 0);
                    b.reg_read(10, mreg::kIrqEnable, 0);
                    b.reg_read(11, mreg::kState, state_word(MirrorState::off, true, 0, 0));
                    b.reg_read(12, mreg::kBase, 0);
                    b.reg_read(13, mreg::kTimeout, mreg::kTimeoutReset);
                    b.reg_read(14, mreg::kMissed, 0);
                    b.reg_read(15, mreg::kHeld, 0);
                    b.run(20);
                  },
                  nullptr});
  list.push_back({"wrong MIRROR_TIMEOUT reset value", true,
                  [](Bench& b) {
                    b.reg_read(6, mreg::kTimeout, 0);
                    b.run(20);
                  },
                  nullptr});

  list.push_back({"mirrored write with its partner address", false,
                  [](Bench& b) {
                    b.reg_write(6, mreg::kBase, 0x5);
                    b.base(0x5);
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.write(mirrored(0, 0x1000, 10, 40, 50));
                    b.reg_read(30, mreg::kState, state_word(MirrorState::sync, true, 1, 0));
                    b.run(60);
                  },
                  [](const MirrorModel& m) { return expect(m.stats().mirrored == 1, "not mirrored"); }});
  list.push_back({"link AW without MIRROR_BASE", true,
                  [](Bench& b) {
                    b.reg_write(6, mreg::kBase, 0x5);
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.write(mirrored(0, 0x1000, 10, 40, 50));
                    b.run(60);
                  },
                  nullptr});
  list.push_back({"OKAY to the bridge before the link B", true,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    Plan write = mirrored(0, 0x1000, 10, 40, 50);
                    write.bridge_b = 45;
                    b.write(write);
                    b.run(60);
                  },
                  nullptr});
  list.push_back({"mirrored write never sent on the link", true,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.write(plain(0, 0x1000, 10, 40));
                    b.run(60);
                  },
                  nullptr});

  list.push_back(
      {"treatment fixed by the state of the leave cycle", false, [](Bench& b) { treatment_at_exit(b, false); },
       [](const MirrorModel& m) {
         return expect(m.stats().plain == 1 && m.stats().mirrored == 1, "treatments not plain then mirrored");
       }});
  list.push_back({"write leaving with the EN write sent on the link", true,
                  [](Bench& b) { treatment_at_exit(b, true); }, nullptr});

  list.push_back({"B table: fabric errors pass, copies counted", false,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    Plan first = mirrored(0, 0x1000, 10, 40, 44, 1);
                    first.fabric_resp = first.bridge_resp = Resp::slverr;
                    Plan second = mirrored(1, 0x2000, 11, 41, 45, 2);
                    second.fabric_resp = second.bridge_resp = Resp::decerr;
                    Plan third = plain(2, 0x3000, 12, 42, 3);
                    third.persistent = false;
                    third.fabric_resp = third.bridge_resp = Resp::slverr;
                    b.write(first);
                    b.write(second);
                    b.write(third);
                    b.reg_read(60, mreg::kMissed, 2);
                    b.reg_read(61, mreg::kStatus, mreg::kMissedBit);
                    b.reg_read(62, mreg::kState, state_word(MirrorState::sync, true, 0, 0));
                    b.run(70);
                  },
                  nullptr});
  list.push_back({"B table: OKAY for a fabric error", true,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    Plan first = mirrored(0, 0x1000, 10, 40, 44, 1);
                    first.fabric_resp = Resp::slverr;
                    b.write(first);
                    b.run(70);
                  },
                  nullptr});
  list.push_back({"B table: link SLVERR breaks and answers SLVERR", false,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    Plan write = mirrored(0, 0x1000, 10, 40, 50);
                    write.link_resp = write.bridge_resp = Resp::slverr;
                    b.write(write);
                    b.reg_read(55, mreg::kMissed, 1);
                    b.reg_read(56, mreg::kStatus, mreg::kLinkErr | mreg::kMissedBit);
                    b.reg_read(57, mreg::kState, state_word(MirrorState::broken, true, 0, 0));
                    b.run(60);
                  },
                  [](const MirrorModel& m) {
                    return expect(
                        m.breaks().size() == 1 && m.breaks()[0].causes == mreg::kLinkErr && m.breaks()[0].cycle == 51,
                        "no LINK_ERR break in cycle 51");
                  }});

  list.push_back({"timeout break with the link B in the break cycle", false,
                  [](Bench& b) { break_with_b(b, true, Resp::okay); },
                  [](const MirrorModel& m) { return break_with_b_check(m, true); }});
  list.push_back({"timeout break: matched write answered SLVERR", true,
                  [](Bench& b) { break_with_b(b, true, Resp::slverr); }, nullptr});
  list.push_back({"link-down break with the link B in the break cycle", false,
                  [](Bench& b) { break_with_b(b, false, Resp::okay); },
                  [](const MirrorModel& m) { return break_with_b_check(m, false); }});
  list.push_back({"link-down break: matched write answered SLVERR", true,
                  [](Bench& b) { break_with_b(b, false, Resp::slverr); }, nullptr});
  list.push_back({"owed B counted as a match", true,
                  [](Bench& b) {
                    // without the owed drop the second write would take the late B as its own
                    b.model.set_strict_timing(false);
                    b.reg_write(6, mreg::kTimeout, 20);
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    Plan first = mirrored(0, 0x1000, 10, 20, 32, 1);
                    first.bridge_b = 35;
                    Plan second = mirrored(0, 0x1040, 11, 21, 40, 2);
                    second.bridge_b = 42;
                    b.write(first);
                    b.write(second);
                    b.run(60);
                  },
                  nullptr});

  list.push_back(
      {"timeout in OFF: stale, state kept, EN refused while owed", false, timeout_off, [](const MirrorModel& m) {
         if (m.expiries().size() != 1) return std::string("expected one expiry");
         return expect(m.expiries()[0].state == MirrorState::off && m.expiries()[0].cycle == 33 && m.breaks().empty(),
                       "expiry not in OFF at cycle 33, or a break");
       }});
  list.push_back({"no timeout can happen in BROKEN", false,
                  [](Bench& b) {
                    b.reg_write(6, mreg::kTimeout, 20);
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.link_level(14, false);
                    Plan write = mirrored(0, 0x1000, 10, 20, kNone);
                    write.bridge_b = 22;
                    write.bridge_resp = Resp::slverr;
                    b.write(write);
                    b.link_b(30, 0, Resp::slverr);
                    b.run(60);
                  },
                  [](const MirrorModel& m) {
                    return expect(m.expiries().empty() && m.breaks().size() == 1 && m.breaks()[0].cycle == 15,
                                  "expected one link-down break in 15 and no expiry");
                  }});
  list.push_back({"refusal rules of EN, RESUME and the configuration", false, refusals, nullptr});
  list.push_back({"RESUME accepted in SYNC", true,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.reg_write(10, mreg::kCmd, mreg::kResume);
                    b.run(20);
                  },
                  nullptr});
  list.push_back({"MIRROR_BASE taken with a link burst outstanding", true,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.write(mirrored(0, 0x1000, 10, 20, 40));
                    b.reg_write(25, mreg::kCtrl, 0);
                    b.reg_write(30, mreg::kBase, 1);
                    b.run(60);
                  },
                  nullptr});
  list.push_back({"EN with the last link B in the cycle before, accepted", false,
                  [](Bench& b) { en_at_boundary(b, false); }, nullptr});
  list.push_back({"EN with the last link B in the cycle before, refused", false,
                  [](Bench& b) { en_at_boundary(b, true); }, nullptr});
  list.push_back({"EN 0 in a break cycle", false, [](Bench& b) { break_cycle_writes(b, true); },
                  [](const MirrorModel& m) {
                    return expect(m.breaks().size() == 1 && m.breaks()[0].en_cleared && m.stats().broken == 1,
                                  "break with EN 0 and a broken write not seen");
                  }});
  list.push_back({"RESUME in a break cycle refused", false, [](Bench& b) { break_cycle_writes(b, false); }, nullptr});

  list.push_back({"overlap held until the other write's B", false, [](Bench& b) { overlap(b, 35, 22); },
                  [](const MirrorModel& m) { return expect(m.stats().held_cycles == 22, "held cycles"); }});
  list.push_back({"overlap released one cycle early", true, [](Bench& b) { overlap(b, 34, 21); }, nullptr});
  list.push_back({"overlap released one cycle late", true, [](Bench& b) { overlap(b, 36, 23); }, nullptr});
  list.push_back(
      {"entry freed in the stage 1 compare cycle", false, [](Bench& b) { free_in_compare(b, 24, 25, 0); }, nullptr});
  list.push_back(
      {"entry freed in the first stage 2 cycle", false, [](Bench& b) { free_in_compare(b, 25, 26, 1); }, nullptr});
  list.push_back({"entry freed in the first stage 2 cycle, not held", true,
                  [](Bench& b) { free_in_compare(b, 25, 25, 0); }, nullptr});
  list.push_back({"EN with a plain persistent write outstanding holds the mirrored one", false,
                  [](Bench& b) { en_with_plain_outstanding(b, 63); },
                  [](const MirrorModel& m) { return expect(m.stats().held_cycles == 36, "held cycles"); }});
  list.push_back({"EN with a plain persistent write outstanding, not held", true,
                  [](Bench& b) { en_with_plain_outstanding(b, 27); }, nullptr});

  list.push_back({"broken write answered SLVERR after RESUME", false,
                  [](Bench& b) { broken_then_resume(b, Resp::slverr); }, nullptr});
  list.push_back(
      {"broken write answered OKAY after RESUME", true, [](Bench& b) { broken_then_resume(b, Resp::okay); }, nullptr});

  list.push_back({"copies equal after a mirrored write", false, [](Bench& b) { copies(b, 0, false); }, nullptr});
  list.push_back({"partner copy differs", true, [](Bench& b) { copies(b, 1, false); }, nullptr});
  list.push_back({"local copy differs", true, [](Bench& b) { copies(b, 2, false); }, nullptr});
  list.push_back(
      {"partner copy missing at a snapshot after the OKAY", true, [](Bench& b) { copies(b, 3, true); }, nullptr});
  list.push_back(
      {"partner copy absent at a snapshot before the link B", false, [](Bench& b) { copies(b, 3, false); }, nullptr});
  list.push_back({"unmirrored last write leaves the copies unchecked", false,
                  [](Bench& b) {
                    b.reg_write(8, mreg::kCtrl, mreg::kEn);
                    b.write(mirrored(0, 0x1000, 10, 20, 22, 1));
                    b.reg_write(30, mreg::kCtrl, 0);
                    b.write(plain(1, 0x1000, 40, 50, 2));
                    b.run(60);
                    gdv::PersistImage local;
                    gdv::PersistImage partner;
                    for (int byte = 0; byte < 64; ++byte) {
                      local.write(0x1000 + byte, beat_data(2, 0)[byte], 1);
                      partner.write(0x1000 + byte, beat_data(1, 0)[byte], 0);
                    }
                    b.model.check_images(local, partner, 60);
                  },
                  [](const MirrorModel& m) {
                    return expect(m.stats().bytes_compared == 0, "bytes compared behind an unmirrored write");
                  }});

  list.push_back({"interrupt a cycle after status and enable", false, [](Bench& b) { interrupt(b, 22); }, nullptr});
  list.push_back({"interrupt in the cycle of the status event", true, [](Bench& b) { interrupt(b, 21); }, nullptr});

  return list;
}

}  // namespace

int main() {
  int failures = 0;
  for (const Case& test : cases()) {
    Bench bench;
    test.body(bench);
    const bool mismatch = bench.model.mismatch_count() != 0;
    std::string extra = test.check && !mismatch ? test.check(bench.model) : std::string();
    const bool pass = mismatch == test.expect_mismatch && extra.empty();
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", test.name);
    if (!pass) {
      ++failures;
      if (!extra.empty()) std::printf("    %s\n", extra.c_str());
      for (const std::string& error : bench.model.errors()) std::printf("    %s\n", error.c_str());
    } else if (mismatch) {
      std::printf("    caught: %s\n", bench.model.first_error().c_str());
    }
  }
  std::printf(failures ? "TEST FAILED: %d cases\n" : "TEST PASSED\n", failures);
  return failures ? 1 : 0;
}
