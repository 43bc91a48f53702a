#include <algorithm>

#include "../../include/gdv_drain_regs.h"
#include "gdv_model.h"
#include "gdv_model_util.h"

namespace gdv {
namespace model {

namespace {

constexpr uint32_t kStatusMask = 0x3F;
constexpr uint64_t kGatherCycles = 19;
constexpr uint64_t kStatusLatency = 3;
constexpr uint32_t kHostTrackerCap = 128;
constexpr size_t kHostReadTrackerCap = 64;

enum : int { idle = 0, quiesce = 1, gather = 2, log = 3, done = 4, release = 5 };

bool aligned_register(uint16_t addr) { return (addr & 3) == 0 && addr <= GDV_DRAIN_REG_GLITCH_COUNT; }

bool configuration(uint16_t addr) {
  switch (addr) {
    case GDV_DRAIN_REG_CTRL:
    case GDV_DRAIN_REG_FILTER:
    case GDV_DRAIN_REG_LIMIT:
    case GDV_DRAIN_REG_LOG_LIMIT:
    case GDV_DRAIN_REG_LOG_ADDR_LO:
    case GDV_DRAIN_REG_LOG_ADDR_HI:
    case GDV_DRAIN_REG_LOG_ID:
      return true;
    default:
      return false;
  }
}

uint32_t log_word(const std::array<uint8_t, 128>& data, int word) { return word_at(data.data() + 4 * word); }

const char* state_name(int state) {
  static const char* names[] = {"IDLE", "QUIESCE", "GATHER", "LOG", "DONE", "RELEASE"};
  return state >= 0 && state <= release ? names[state] : "?";
}

// the count n in [lo, hi] whose low 16 bits are the field, or -1
int64_t unwrap(uint32_t field, uint64_t lo, uint64_t hi) {
  if (hi < lo) return -1;
  int64_t found = -1;
  for (uint64_t count = lo + ((field - lo) & 0xFFFF); count <= hi; count += 0x10000) found = static_cast<int64_t>(count);
  return found;
}

}  // namespace

// reset and stepping

void ReferenceModel::drain_reset(uint64_t cycle, bool asserted) {
  drain_advance(cycle);
  drain_regs_ = DrainRegs();
  drain_prev_ = DrainRegs();
  drain_apb_queue_.clear();
  log_b_queue_.clear();
  bursts_.clear();
  ack_before_ = false;
  request_history_.fill(false);
  request_high_ = false;
  request_rise_ = kNever;
  ack_rise_ = kNever;
  ack_deadline_ = kNever;
  ack_checked_ = 0;
  drain_in_reset_ = asserted;
  if (!asserted) drain_release_cycle_ = cycle;
  // the release reaches the logic two edges after rst_n is sampled high
  drain_active_ = asserted ? kNever : cycle + 2;
}

void ReferenceModel::drain_advance(uint64_t cycle) {
  if (drain_frozen_) return;
  while (drain_next_cycle_ < cycle) drain_step(drain_next_cycle_++);
}

void ReferenceModel::check_drain_level(uint64_t cycle, int signal, const char* name, bool seen, bool expected) {
  const uint32_t bit = 1u << signal;
  if (seen == expected) {
    level_mismatch_ &= ~bit;
    return;
  }
  if (level_mismatch_ & bit) return;
  level_mismatch_ |= bit;
  fail(cycle, std::string(name) + " is " + std::to_string(seen) + ", expected " + std::to_string(expected) +
                  " (sequencer state " + state_name(drain_regs_.state) + ")");
}

void ReferenceModel::drain_step(uint64_t cycle) {
  DrainRegs& now = drain_regs_;
  const bool ack = seen_ack_;
  const bool request = seen_request_;

  // bridge side of the handshake, from the observed levels
  if (ack && !(request_history_[0] && request_history_[1]) && !drain_in_reset_) {
    fail(cycle, "bridge_drain_quiesce_ack high without the request in the two cycles before");
  }
  if (ack_before_ && request_history_[0] && !ack && !drain_in_reset_) {
    fail(cycle, "bridge_drain_quiesce_ack fell while the request stayed high");
  }
  if (ack && !ack_before_ && !drain_in_reset_) check_ack_rise(cycle);
  if (request && !ack && request_high_ && !drain_in_reset_) check_ack_deadline(cycle);

  const bool active = drain_active_ != kNever && cycle >= drain_active_;
  if (!active) {
    // levels are reported again from the release on, and must all be low until the logic leaves reset
    if (!drain_in_reset_ && cycle >= drain_release_cycle_) {
      check_drain_level(cycle, 0, "drain_bridge_quiesce_req", request, false);
      check_drain_level(cycle, 1, "drain_done", seen_done_, false);
      check_drain_level(cycle, 2, "drain_ok", seen_ok_, false);
      check_drain_level(cycle, 3, "drain_irq", seen_irq_, false);
    }
    while (!drain_apb_queue_.empty() && drain_apb_queue_.front().cycle <= cycle) {
      fail(cycle, "drain APB access completed while the sequencer is in reset");
      drain_apb_queue_.pop_front();
    }
    while (!log_b_queue_.empty() && log_b_queue_.front().cycle <= cycle) log_b_queue_.pop_front();
    drain_prev_ = now;
    shift_levels(ack, request);
    return;
  }

  Drain* drain = drains_.empty() ? nullptr : &drains_.back();
  if (drain && now.state == done && drain->ok == 2) now.ok = seen_ok_;

  check_drain_level(cycle, 0, "drain_bridge_quiesce_req", request, now.request);
  check_drain_level(cycle, 1, "drain_done", seen_done_, now.done);
  check_drain_level(cycle, 2, "drain_ok", seen_ok_, now.ok);
  check_drain_level(cycle, 3, "drain_irq", seen_irq_, now.irq);

  DrainRegs next = now;
  uint32_t sets = 0;
  const bool enabled = (now.ctrl & GDV_DRAIN_CTRL_PF_EN) != 0;
  const uint32_t length = std::max<uint32_t>(1, now.filter & 0xFFFF);

  // synchronizer and filter
  next.sync_first = power_low_;
  next.synced = now.sync_first;
  next.run = now.synced ? std::min<uint32_t>(now.run + 1, 0x20000) : 0;
  next.filtered = now.synced && (now.filtered || next.run >= length);
  if (!now.synced && drain_prev_.synced && !now.filtered) {
    next.glitches = static_cast<uint16_t>(std::min<uint32_t>(now.glitches + 1u, 0xFFFF));
    sets |= GDV_DRAIN_STATUS_GLITCH;
  }
  if (now.filtered && !drain_prev_.filtered && !enabled) sets |= GDV_DRAIN_STATUS_PF_IGNORED;

  // firmware access of this cycle
  const ApbEvent* access = nullptr;
  while (!drain_apb_queue_.empty() && drain_apb_queue_.front().cycle < cycle) drain_apb_queue_.pop_front();
  if (!drain_apb_queue_.empty() && drain_apb_queue_.front().cycle == cycle) access = &drain_apb_queue_.front();
  const bool power_trigger = now.state == idle && now.filtered && enabled;
  bool start = false;
  bool releasing = false;
  uint32_t cleared = 0;
  ApbEvent read;
  const bool reading = access && !access->write && aligned_register(access->addr);
  if (access) {
    read = *access;
    drain_apb_access(*access, power_trigger, next, start, releasing, cleared);
    drain_apb_queue_.pop_front();
  }

  // log responses of this cycle, dropped unless the sequencer waits for one
  const BEvent* response = nullptr;
  while (!log_b_queue_.empty() && log_b_queue_.front().cycle < cycle) log_b_queue_.pop_front();
  if (!log_b_queue_.empty() && log_b_queue_.front().cycle == cycle) response = &log_b_queue_.front();

  const bool adds_cause = now.filtered && enabled;
  switch (now.state) {
    case idle:
      if (power_trigger || start) drain_trigger(cycle, power_trigger, start, next);
      break;
    case quiesce: {
      const uint64_t k = cycle - drain->t0;
      if (adds_cause) next.cause_power = true;
      if (ack && k < drain->limit) {
        drain->clean = true;
        drain->ack_time = static_cast<uint32_t>(k);
        drain->quiesce_time = static_cast<uint32_t>(k);
      } else if (k >= drain->limit) {
        drain->clean = false;
        drain->ack_time = GDV_DRAIN_TIME_NONE;
        drain->quiesce_time = drain->limit;
        sets |= GDV_DRAIN_STATUS_TIMEOUT;
      } else {
        break;
      }
      drain->quiesce_end = cycle;
      drain->gather_start = cycle + 1;
      next.clean = drain->clean;
      next.ack_time = drain->ack_time;
      next.state = gather;
      break;
    }
    case gather:
      if (adds_cause) next.cause_power = true;
      if (cycle - drain->gather_start + 1 < kGatherCycles) break;
      drain->log_cause_power = next.cause_power;
      drain->log_cause_start = next.cause_start;
      if (drain->log_enable) {
        DrainBurst burst;
        burst.drain = drains_.size() - 1;
        burst.log_start = cycle + 1;
        burst.log_limit = drain->log_limit;
        burst.addr = drain->log_addr;
        burst.id = drain->count & 0xF;
        drain->burst = static_cast<int>(bursts_.size());
        drain->log_start = cycle + 1;
        bursts_.push_back(burst);
        next.state = log;
      } else {
        enter_done(*drain, cycle, next);
      }
      break;
    case log: {
      if (adds_cause) next.cause_power = true;
      const uint64_t elapsed = cycle - drain->log_start;
      const DrainBurst& burst = bursts_[drain->burst];
      if (response && burst.b_cycle == cycle && elapsed < drain->log_limit) {
        drain->log_okay = response->resp == Resp::okay;
        if (!drain->log_okay) sets |= GDV_DRAIN_STATUS_LOG_ERR;
      } else if (elapsed >= drain->log_limit) {
        sets |= GDV_DRAIN_STATUS_LOG_TIMEOUT;
      } else {
        break;
      }
      enter_done(*drain, cycle, next);
      break;
    }
    case done:
      if (cycle == drain->done_start) sets |= GDV_DRAIN_STATUS_DONE;
      if (releasing) {
        next.state = release;
        next.request = false;
        next.done = false;
        next.ok = false;
      }
      break;
    case release:
      if (!ack) next.state = idle;
      break;
    default:
      break;
  }
  if (response) log_b_queue_.pop_front();

  // status and interrupt, where a set in the cycle of a write of 1 wins
  next.status = ((now.status & ~cleared) | sets) & kStatusMask;
  next.irq = (now.status & now.irq_enable & kStatusMask) != 0;
  if (reading) check_drain_read(read);

  drain_prev_ = now;
  drain_regs_ = next;
  shift_levels(ack, request);
}

void ReferenceModel::shift_levels(bool ack, bool request) {
  ack_before_ = ack;
  request_history_[1] = request_history_[0];
  request_history_[0] = request;
}

void ReferenceModel::enter_done(Drain& drain, uint64_t cycle, DrainRegs& next) {
  drain.done_start = cycle + 1;
  drain.ok = predict_ok(drain);
  next.state = done;
  next.done = true;
  next.ok = drain.ok == 1;
  next.done_time = static_cast<uint32_t>(drain.done_start - drain.t0);
}

void ReferenceModel::drain_trigger(uint64_t cycle, bool power, bool start, DrainRegs& next) {
  const DrainRegs& now = drain_regs_;
  Drain drain;
  drain.number = drains_.size();
  drain.trigger = cycle;
  drain.t0 = cycle + 1;
  drain.log_enable = (now.ctrl & GDV_DRAIN_CTRL_LOG_EN) != 0;
  drain.limit = now.limit & GDV_DRAIN_LIMIT_MASK;
  drain.log_limit = now.log_limit & GDV_DRAIN_LIMIT_MASK;
  drain.log_addr = (uint64_t(now.addr_hi & GDV_DRAIN_LOG_ADDR_HI_MASK) << 32) | (now.addr_lo & GDV_DRAIN_LOG_ADDR_LO_MASK);
  drain.log_id = now.log_id;
  drain.count = static_cast<uint16_t>(now.count + 1);
  drains_.push_back(drain);
  ++checked_.drains;

  next.count = drain.count;
  next.state = quiesce;
  next.request = true;
  next.cause_power = power;
  next.cause_start = start;
  next.clean = false;
}

// firmware port

// a read returns the register as it is in its first access cycle, the acknowledge bit included
void ReferenceModel::check_drain_read(const ApbEvent& ev) {
  const uint32_t value = drain_register(drain_prev_, ev.addr, ack_before_);
  if (value == ev.rdata) return;
  fail(ev.cycle, "drain APB read " + hex(ev.addr) + " in " + state_name(drain_regs_.state) + ": read " +
                     hex(ev.rdata) + ", expected " + hex(value));
}

uint32_t ReferenceModel::drain_register(const DrainRegs& regs, uint16_t addr, bool ack) const {
  switch (addr) {
    case GDV_DRAIN_REG_ID:
      return GDV_DRAIN_ID;
    case GDV_DRAIN_REG_CTRL:
      return regs.ctrl;
    case GDV_DRAIN_REG_STATUS:
      return regs.status;
    case GDV_DRAIN_REG_IRQ_EN:
      return regs.irq_enable;
    case GDV_DRAIN_REG_STATE:
      return uint32_t(regs.state) | uint32_t(regs.request) << 4 | uint32_t(ack) << 5 | uint32_t(regs.done) << 6 |
             uint32_t(regs.ok) << 7 | uint32_t(regs.filtered) << 8 | uint32_t(regs.synced) << 9 |
             uint32_t(regs.cause_power) << 12 | uint32_t(regs.cause_start) << 13 | uint32_t(regs.clean) << 14;
    case GDV_DRAIN_REG_FILTER:
      return regs.filter;
    case GDV_DRAIN_REG_LIMIT:
      return regs.limit;
    case GDV_DRAIN_REG_LOG_LIMIT:
      return regs.log_limit;
    case GDV_DRAIN_REG_LOG_ADDR_LO:
      return regs.addr_lo;
    case GDV_DRAIN_REG_LOG_ADDR_HI:
      return regs.addr_hi;
    case GDV_DRAIN_REG_LOG_ID:
      return regs.log_id;
    case GDV_DRAIN_REG_COUNT:
      return regs.count;
    case GDV_DRAIN_REG_ACK_TIME:
      return regs.ack_time;
    case GDV_DRAIN_REG_DONE_TIME:
      return regs.done_time;
    case GDV_DRAIN_REG_GLITCH_COUNT:
      return regs.glitches;
    default:
      return 0;
  }
}

void ReferenceModel::drain_apb_access(const ApbEvent& ev, bool trigger, DrainRegs& next, bool& start,
                                      bool& releasing, uint32_t& cleared) {
  const DrainRegs& now = drain_regs_;
  const uint64_t cycle = ev.cycle;
  const std::string context = std::string("drain APB ") + (ev.write ? "write " : "read ") + hex(ev.addr) +
                              (ev.write ? " data " + hex(ev.wdata) : std::string()) + " in " +
                              state_name(now.state);
  auto expect_error = [&](bool error, const std::string& why) {
    if (error != ev.slverr) fail(cycle, context + (error ? ": no PSLVERR, expected for " : ": PSLVERR, but ") + why);
  };
  ++checked_.drain_apb;

  if (!aligned_register(ev.addr)) {
    expect_error(true, "an address that names no register");
    return;
  }
  if (!ev.write) {
    expect_error(false, "the register is mapped");
    return;
  }
  if (ev.strb != 0xF) {
    expect_error(true, "strobes " + hex(ev.strb));
    return;
  }

  const uint32_t value = ev.wdata;
  if (configuration(ev.addr)) {
    const bool refused = now.state != idle || trigger;
    expect_error(refused, refused ? (now.state != idle ? "a configuration write outside IDLE"
                                                       : "a configuration write in the cycle of a trigger")
                                  : "the register is writable in IDLE");
    if (refused) return;
    switch (ev.addr) {
      case GDV_DRAIN_REG_CTRL:
        next.ctrl = value & (GDV_DRAIN_CTRL_PF_EN | GDV_DRAIN_CTRL_LOG_EN);
        break;
      case GDV_DRAIN_REG_FILTER:
        next.filter = value & 0xFFFF;
        break;
      case GDV_DRAIN_REG_LIMIT:
        next.limit = value & GDV_DRAIN_LIMIT_MASK;
        break;
      case GDV_DRAIN_REG_LOG_LIMIT:
        next.log_limit = value & GDV_DRAIN_LIMIT_MASK;
        break;
      case GDV_DRAIN_REG_LOG_ADDR_LO:
        next.addr_lo = value & GDV_DRAIN_LOG_ADDR_LO_MASK;
        break;
      case GDV_DRAIN_REG_LOG_ADDR_HI:
        next.addr_hi = value & GDV_DRAIN_LOG_ADDR_HI_MASK;
        break;
      default:
        next.log_id = value;
        break;
    }
    return;
  }
  switch (ev.addr) {
    case GDV_DRAIN_REG_CMD: {
      const uint32_t command = value & (GDV_DRAIN_CMD_START | GDV_DRAIN_CMD_RELEASE);
      if (command == (GDV_DRAIN_CMD_START | GDV_DRAIN_CMD_RELEASE)) {
        expect_error(true, "START and RELEASE together");
      } else if (command == GDV_DRAIN_CMD_START) {
        expect_error(now.state != idle, now.state != idle ? "START outside IDLE" : "START in IDLE");
        start = now.state == idle;
      } else if (command == GDV_DRAIN_CMD_RELEASE) {
        const bool held = now.filtered && (now.ctrl & GDV_DRAIN_CTRL_PF_EN);
        const bool refused = now.state != done || held;
        expect_error(refused, now.state != done ? "RELEASE outside DONE"
                              : held            ? "RELEASE with the filtered warning high and PF_EN set"
                                                : "RELEASE in DONE with the warning clear");
        releasing = !refused;
      } else {
        expect_error(false, "a command with neither bit has no effect");
      }
      break;
    }
    case GDV_DRAIN_REG_STATUS:
      expect_error(false, "DRAIN_STATUS can be written at any time");
      cleared = value & kStatusMask;
      break;
    case GDV_DRAIN_REG_IRQ_EN:
      expect_error(false, "DRAIN_IRQ_EN can be written at any time");
      next.irq_enable = value & kStatusMask;
      break;
    default:
      expect_error(false, "writes to read-only registers are ignored");
      break;
  }
}

// observer events of the sequencer

void ReferenceModel::on_drain_apb(const ApbEvent& ev) {
  advance(ev.cycle);
  if (ev.cycle <= reset_release_ || in_reset_) fail(ev.cycle, "drain APB access completed while the block is in reset");
  // a transfer that completes shows that the release has reached the logic
  if (!drain_in_reset_ && ev.cycle < drain_active_) drain_active_ = std::max(ev.cycle, reset_release_ + 1);
  drain_apb_queue_.push_back(ev);
}

void ReferenceModel::on_power(const PowerEvent& ev) {
  advance(ev.cycle);
  power_low_ = ev.failing;
}

void ReferenceModel::on_quiesce_req(const LevelEvent& ev) {
  advance(ev.cycle);
  seen_request_ = ev.level;
  if (ev.level && !request_high_) {
    request_high_ = true;
    request_rise_ = ev.cycle;
    ack_rise_ = kNever;
    ack_deadline_ = kNever;
    ack_checked_ = 0;
    if (!drains_.empty() && drains_.back().t0 == ev.cycle) {
      for (int host = 0; host < kHosts; ++host) drains_.back().streams[host] = hosts_[host].next_stream;
    }
  } else if (!ev.level) {
    request_high_ = false;
  }
}

void ReferenceModel::on_quiesce_ack(const LevelEvent& ev) {
  advance(ev.cycle);
  seen_ack_ = ev.level;
  if (ev.level && request_high_ && ack_rise_ == kNever) {
    ack_rise_ = ev.cycle;
    if (!drains_.empty() && drains_.back().t0 == request_rise_) drains_.back().ack_rise = ev.cycle;
  }
}

void ReferenceModel::on_drain_done(const LevelEvent& ev) {
  advance(ev.cycle);
  seen_done_ = ev.level;
}

void ReferenceModel::on_drain_ok(const LevelEvent& ev) {
  advance(ev.cycle);
  seen_ok_ = ev.level;
}

void ReferenceModel::on_drain_irq(const LevelEvent& ev) {
  advance(ev.cycle);
  seen_irq_ = ev.level;
}

// A burst is offered in its first LOG cycle, or in the cycle after the last earlier burst's AW or W handshake and
// the B of an earlier burst with its AWID, from what was seen before now. kNever while it is still held back.
uint64_t ReferenceModel::burst_offer(size_t index, uint64_t now) const {
  const DrainBurst& burst = bursts_[index];
  uint64_t offer = burst.log_start;
  for (size_t earlier = 0; earlier < index; ++earlier) {
    if (burst_withdrawn(earlier, now)) continue;
    const DrainBurst& other = bursts_[earlier];
    uint64_t ends[3] = {other.aw_cycle, other.w_cycle, other.id == burst.id ? other.b_cycle : 0};
    for (uint64_t end : ends) {
      if (end == kNever || end >= now) return kNever;
      offer = std::max(offer, end + 1);
    }
  }
  return offer;
}

// a burst still held back when its LOG_LIMIT runs out is never offered
bool ReferenceModel::burst_withdrawn(size_t index, uint64_t now) const {
  const DrainBurst& burst = bursts_[index];
  const uint64_t expiry = burst.log_start + burst.log_limit;
  if (burst.aw_cycle != kNever || burst.beats > 0 || now <= expiry) return false;
  const uint64_t offer = burst_offer(index, expiry + 1);
  return offer == kNever || offer > expiry;
}

void ReferenceModel::on_log_aw(const AddrEvent& ev) {
  advance(ev.cycle);
  const std::string context = "log AW id " + hex(ev.id) + " addr " + hex(ev.addr) + " len " + std::to_string(ev.len);
  size_t index = 0;
  while (index < bursts_.size() && (bursts_[index].aw_cycle != kNever || burst_withdrawn(index, ev.cycle))) ++index;
  if (index == bursts_.size()) {
    fail(ev.cycle, context + ": no log burst is offered");
    return;
  }
  DrainBurst& burst = bursts_[index];
  const uint64_t offer = burst_offer(index, ev.cycle);
  if (offer == kNever || offer > ev.cycle) {
    fail(ev.cycle, context + ": accepted before the burst of drain " + std::to_string(burst.drain + 1) +
                       " was offered (LOG from " + std::to_string(burst.log_start) + ")");
  }
  if (ev.id != burst.id || ev.addr != burst.addr || ev.len != 1 || ev.size != 6 || ev.burst != 1 || ev.user != 1) {
    fail(ev.cycle, context + " size " + std::to_string(ev.size) + " burst " + std::to_string(ev.burst) + " user " +
                       std::to_string(ev.user) + ", expected id " + hex(burst.id) + " addr " + hex(burst.addr) +
                       " len 1 size 6 INCR persistent");
  }
  burst.aw_cycle = ev.cycle;
}

void ReferenceModel::on_log_w(const MemWEvent& ev) {
  advance(ev.cycle);
  size_t index = 0;
  while (index < bursts_.size() && (bursts_[index].beats == 2 || burst_withdrawn(index, ev.cycle))) ++index;
  if (index == bursts_.size()) {
    fail(ev.cycle, "log W beat with no log burst offered");
    return;
  }
  DrainBurst& burst = bursts_[index];
  const int beat = burst.beats++;
  const std::string context = "log W beat " + std::to_string(beat) + " of drain " + std::to_string(burst.drain + 1);
  const uint64_t offer = burst_offer(index, ev.cycle);
  if (offer == kNever || offer > ev.cycle) {
    fail(ev.cycle, context + ": accepted before the burst was offered (LOG from " + std::to_string(burst.log_start) + ")");
  }
  if (ev.strb != ~uint64_t{0} || ev.last != (beat == 1)) {
    fail(ev.cycle, context + ": strobes " + hex(ev.strb) + " WLAST " + std::to_string(ev.last) +
                       ", expected all strobes and WLAST on the second beat");
  }
  std::copy(ev.data.begin(), ev.data.end(), burst.data.begin() + 64 * beat);
  if (beat == 1) {
    burst.w_cycle = ev.cycle;
    check_log(burst);
  }
}

// the first B with a burst's AWID after its AW and last W belongs to it
void ReferenceModel::on_log_b(const BEvent& ev) {
  advance(ev.cycle);
  DrainBurst* owner = nullptr;
  for (DrainBurst& burst : bursts_) {
    if (burst.id == ev.id && burst.b_cycle == kNever && burst.aw_cycle < ev.cycle && burst.w_cycle < ev.cycle) {
      owner = &burst;
      break;
    }
  }
  if (!owner) {
    fail(ev.cycle, "log B id " + hex(ev.id) + " for no log burst that was written");
  } else {
    owner->b_cycle = ev.cycle;
  }
  log_b_queue_.push_back(ev);
}

// quiesce as the bridge must keep it

void ReferenceModel::check_refused(const AddrEvent& ev, const char* channel) {
  if (!request_high_ || ev.cycle <= request_rise_) return;
  fail(ev.cycle, "host " + std::to_string(ev.host) + " " + channel + " handshake (id " + hex(ev.id) + " addr " +
                     hex(ev.addr) + ") completed during the quiesce, whose drain point was cycle " +
                     std::to_string(request_rise_ + 1));
}

// a write segment is dropped at a link fall after its acceptance unless its last W beat came before the fall.
// The model marks it only once that beat is seen, which on a dead link may be long after the fall.
uint64_t ReferenceModel::segment_drop(const Segment& segment) const {
  if (!segment.write || segment.issued) return kNever;
  const uint64_t fall = fall_after(segment.host, segment.lookup_cycle);
  if (fall == kNever || segment.dropped) return fall;
  auto found = requests_.find(segment.request);
  if (found == requests_.end()) return kNever;
  const Request& req = found->second;
  return !req.complete || req.last_w_cycle >= fall ? fall : kNever;
}

// bounds on the end of the cycle by which the bridge is quiescent for the requests accepted up to the point. lo
// is the earliest cycle at whose end it can be (kNever while some write has no B yet), and hi one by which it
// surely is (kNever while the model cannot tell). holder names what sets lo.
void ReferenceModel::quiescence(uint64_t point, uint64_t& lo, uint64_t& hi, std::string& holder) const {
  lo = 0;
  hi = 0;
  auto later = [&](uint64_t low, uint64_t high, const std::string& what) {
    if (low > lo || (low == kNever && lo != kNever)) {
      lo = low;
      holder = what;
    }
    hi = std::max(hi, high);
  };

  for (const auto& entry : requests_) {
    const Request& req = entry.second;
    if (req.ev.cycle > point) continue;
    const int host = req.host;
    later(req.ev.cycle + kLookupCycles, req.ev.cycle + kLookupCycles, where(host, req) + " in its lookup");
    if (req.link_down) {
      if (req.write && !req.complete) later(0, kNever, "");
      continue;
    }
    const uint64_t fall = fall_after(host, req.ev.cycle);
    if (req.write) {
      // a dropped write leaves the write path only once its remaining W beats have been taken
      if (fall != kNever && (!req.complete || req.last_w_cycle >= fall)) {
        const uint64_t end = req.complete ? req.last_w_cycle : kNever;
        later(end, end, where(host, req) + " dropped at the link-down, until its last W beat");
        continue;
      }
      if (!req.complete) {
        later(kNever, kNever, where(host, req) + " waiting for W beats");
        continue;
      }
      later(req.last_w_cycle, req.last_w_cycle, where(host, req) + " until its last W beat");
      continue;
    }
    if (!req.resolved) {
      later(0, kNever, "");
      continue;
    }
    if (req.look.kind != Kind::mem) continue;
    uint64_t issued = 0;
    for (uint64_t id : req.segments) {
      auto found = segments_.find(id);
      if (found == segments_.end()) continue;
      issued = std::max(issued, found->second.ar_seen ? found->second.ar_cycle : kNever);
    }
    later(0, issued, "");
  }

  // memory writes retire in order per host, so the walk stops at the first one retired before the point
  for (int host = 0; host < kHosts; ++host) {
    const HostState& state = hosts_[host];
    for (size_t index = state.write_segments.size(); index-- > 0;) {
      auto found = segments_.find(state.write_segments[index]);
      if (found == segments_.end()) continue;
      const Segment& segment = found->second;
      if (segment.lookup_cycle > point) continue;
      const uint64_t drop = segment_drop(segment);
      const uint64_t finish = drop != kNever ? drop : segment.b_cycle;
      if (finish != kNever && finish < point) break;
      later(finish, finish,
            "host " + std::to_string(host) + " memory write to " + hex(segment.row_addr) + " until its memory B");
    }

    // flushes that have a sequence, newest first, since ready never falls along a ring
    for (int group_index = 0; group_index < kGroups; ++group_index) {
      const Group& group = state.groups[group_index];
      for (size_t index = group.flushes.size(); index-- > 0;) {
        const Flush& flush = group.flushes[index];
        if (flush.handshake > point) continue;
        const std::string name = "host " + std::to_string(host) + " group " + std::to_string(group_index) +
                                 " flush " + std::to_string(flush.seq);
        if (flush.writes_open) {
          later(kNever, kNever, name + " waiting for the writes of its epoch");
          continue;
        }
        if (flush.ready < point) break;
        later(flush.ready, flush.ready, name + " until it can complete");
      }
    }
  }
}

void ReferenceModel::check_ack_rise(uint64_t cycle) {
  const uint64_t point = request_rise_;
  if (point == kNever) return;
  uint64_t lo = 0;
  uint64_t hi = 0;
  std::string holder;
  quiescence(point, lo, hi, holder);
  if (lo == kNever || lo + 1 > cycle) {
    fail(cycle, "bridge_drain_quiesce_ack rose before the bridge was quiescent: " + holder +
                    (lo == kNever ? std::string(", not yet seen") : " (cycle " + std::to_string(lo) + ")"));
  }
}

// the acknowledge must rise at most four cycles after the bridge is quiescent with the registered request high.
// The model knows quiescence only to within the register queue and the flush completion after the last B, so
// it allows kSettleCycles more, and checks only once it can tell that every request has been performed.
void ReferenceModel::check_ack_deadline(uint64_t cycle) {
  const uint64_t point = request_rise_;
  if (ack_deadline_ == kNever && cycle < ack_checked_) return;
  if (ack_deadline_ != kNever && cycle <= ack_deadline_) return;
  uint64_t lo = 0;
  uint64_t hi = 0;
  std::string holder;
  quiescence(point, lo, hi, holder);
  ack_checked_ = cycle + 64;
  if (hi == kNever) {
    ack_deadline_ = kNever;
    return;
  }
  ack_deadline_ = std::max(hi + kSettleCycles, point + 1) + 4;
  if (cycle > ack_deadline_) {
    fail(cycle, "bridge_drain_quiesce_ack still low, though the bridge was quiescent by cycle " +
                    std::to_string(hi + kSettleCycles) + " with the request high from " + std::to_string(point));
    ack_deadline_ = kNever;
    ack_checked_ = kNever;
  }
}

// log contents

// the bridge stays quiescent once it has acknowledged, so entries read after that are exact
bool ReferenceModel::entry_exact(const Drain& drain, uint64_t from) const {
  return drain.ack_rise != kNever && drain.ack_rise <= from;
}

std::set<bool> ReferenceModel::error_pending_values(int host, int group_index, uint64_t from, uint64_t to,
                                                    uint64_t completed) const {
  const Group& group = hosts_[host].groups[group_index];
  const std::set<uint32_t> sticky = grp_err_values(host, group_index, from, to);
  bool must = sticky.count(0) == 0;
  bool may = sticky.count(1) != 0;

  // error bits of the epochs that no completed flush covers, the open one included
  auto consider = [&](uint64_t id) {
    auto found = segments_.find(id);
    if (found == segments_.end()) return;
    const Segment& segment = found->second;
    uint64_t error = segment_drop(segment);
    if (error == kNever && segment.b_cycle != kNever && segment.b_resp != Resp::okay) error = segment.b_cycle;
    if (error == kNever) return;
    if (error <= from) must = true;
    if (error <= to) may = true;
  };
  for (uint64_t index = completed; index < group.flushes.size(); ++index) {
    for (uint64_t id : group.flushes[index].writes) consider(id);
  }
  for (uint64_t id : group.open_writes) consider(id);
  if (must) return {true};
  if (!may) return {false};
  return {false, true};
}

std::string ReferenceModel::check_entry(const Drain& drain, int host, int group_index, uint64_t from, uint64_t to,
                                        uint32_t seq, bool last_error, bool error_pending) const {
  const Group& group = hosts_[host].groups[group_index];
  const uint64_t point = drain.t0;
  const bool exact = entry_exact(drain, from);
  uint64_t total = 0;
  for (const Flush& flush : group.flushes) total += flush.handshake <= point;

  uint64_t assigned_lo = total;
  uint64_t assigned_hi = total;
  uint64_t completed_lo = total;
  uint64_t completed_hi = total;
  if (!exact) {
    // a flush is surely placed once it completed or a later request of its host passed the ordering point
    assigned_lo = 0;
    assigned_hi = 0;
    completed_lo = 0;
    completed_hi = 0;
    bool open = false;
    for (uint64_t index = 0; index < total; ++index) {
      const Flush& flush = group.flushes[index];
      if (flush.accept_cycle <= to) assigned_hi = index + 1;
      if (flush.observed <= from || horizon_after(host, flush.stream, false) <= from) assigned_lo = index + 1;
      if (flush.observed <= from) completed_lo = index + 1;
      open |= flush.writes_open || flush.ready >= to;
      if (!open) completed_hi = index + 1;
    }
    assigned_lo = std::max(assigned_lo, completed_lo);
    completed_hi = std::min(completed_hi, assigned_hi);
  }
  const uint32_t assigned_field = seq & 0xFFFF;
  const uint32_t completed_field = seq >> 16;
  const std::string ranges = "assigned " + std::to_string(assigned_lo) + ".." + std::to_string(assigned_hi) +
                             ", completed " + std::to_string(completed_lo) + ".." + std::to_string(completed_hi);
  const int64_t assigned = unwrap(assigned_field, assigned_lo, assigned_hi);
  const int64_t completed = unwrap(completed_field, completed_lo, completed_hi);
  if (assigned < 0 || completed < 0 || completed > assigned) {
    return "sequences " + hex(seq) + ", expected " + ranges;
  }

  // the status of the last completed flush
  if (completed == 0) {
    if (last_error) return "last_error set before any flush completed";
  } else {
    const Flush& flush = group.flushes[completed - 1];
    std::set<uint8_t> statuses;
    if (flush.reported) {
      statuses.insert(flush.status);
    } else {
      statuses = flush_status(host, group_index, flush, exact ? drain.ack_rise : to);
    }
    if (!statuses.count(last_error ? 2 : 1)) {
      return "last_error " + std::to_string(last_error) + ", but sequence " + std::to_string(flush.seq) +
             " completed with status " + std::to_string(*statuses.begin());
    }
  }

  const std::set<bool> pending = error_pending_values(host, group_index, from, to, static_cast<uint64_t>(completed));
  if (!pending.count(error_pending)) {
    return "error_pending " + std::to_string(error_pending) + ", expected " + std::to_string(*pending.begin());
  }
  return {};
}

std::string ReferenceModel::check_host_entry(const Drain& drain, int host, uint64_t from, uint64_t to,
                                             uint32_t trackers, bool busy) const {
  const uint64_t point = drain.t0;
  if (entry_exact(drain, from)) {
    if (trackers != 0 || busy) {
      return "trackers " + std::to_string(trackers) + " busy " + std::to_string(busy) +
             " after the quiesce was acknowledged, expected none";
    }
    return {};
  }
  const HostState& state = hosts_[host];

  // write trackers: lo counts segments issued to memory by the start of the window with no B before its end,
  // hi those that may hold one at some cycle of it. B returns in order per host.
  uint32_t lo = 0;
  uint32_t hi = 0;
  bool holding = false;
  for (size_t index = state.write_segments.size(); index-- > 0;) {
    auto found = segments_.find(state.write_segments[index]);
    if (found == segments_.end()) continue;
    const Segment& segment = found->second;
    if (segment.lookup_cycle > point) continue;
    const uint64_t drop = segment_drop(segment);
    const uint64_t finish = drop != kNever ? drop : segment.b_cycle;
    if (finish != kNever && finish < from) break;
    ++hi;
    if (segment.aw_cycle <= from && (finish == kNever || finish > to)) ++lo;
    holding |= finish == kNever || finish > to;
  }
  hi = std::min(hi, kHostTrackerCap);
  if (trackers < lo || trackers > hi) {
    return "trackers " + std::to_string(trackers) + ", expected " + std::to_string(lo) + " to " + std::to_string(hi);
  }

  // a write that has not retired through the window has either taken its trackers or not been performed
  if (holding && trackers == 0 && !busy) return "no trackers and busy low with a write not retired";

  // a write counts as performed only once its last W beat has been taken, so one still waiting for it sets busy
  bool settled = true;
  for (const auto& entry : requests_) {
    const Request& req = entry.second;
    if (req.host != host || !req.write || req.ev.cycle > point || req.link_down) continue;
    if (fall_after(host, req.ev.cycle) <= to) continue;
    if ((!req.complete || req.last_w_cycle > to) && !busy) {
      return "busy low with " + where(host, req) + " waiting for its W beats";
    }
    if (!req.complete || req.last_w_cycle + kSettleCycles >= from) settled = false;
  }

  // busy is low once a request at least as late as the host's last before the drain point has passed the
  // ordering point, every write has its W beats and the register queue has drained
  const uint64_t streams = drain.streams[host];
  if (streams > 0) {
    const auto& sightings = state.horizon;
    auto last = std::lower_bound(sightings.begin(), sightings.end(), std::make_pair(streams - 1, uint64_t{0}));
    settled &= last != sightings.end() && last->second + kSettleCycles < from;
    for (const auto& write : state.peer_writes) {
      if (write.first >= streams) break;
      const uint64_t landed = std::max(write.second, earlier_writes_retired(host, write.first));
      if (landed == kNever || landed + kSettleCycles >= from) settled = false;
    }
  }
  if (settled && busy) return "busy set although every request of the host had been performed";

  // busy is high while a read waits for a read tracker that the host cannot get, because the host holds its limit
  // of them through the window and the read has no earlier write to be held behind
  size_t held = 0;
  const Request* stuck = nullptr;
  for (const auto& entry : requests_) {
    const Request& req = entry.second;
    if (req.host != host || req.write || req.ev.cycle > point || req.link_down || !req.resolved) continue;
    if (req.look.kind != Kind::mem || fall_after(host, req.ev.cycle) <= to) continue;
    bool issued = false;
    for (uint64_t id : req.segments) {
      auto found = segments_.find(id);
      if (found == segments_.end()) continue;
      const Segment& segment = found->second;
      if (segment.ar_seen && segment.ar_cycle <= from &&
          (segment.done_cycle == kNever || segment.done_cycle > to + kSettleCycles)) {
        ++held;
      }
      issued |= segment.ar_seen && segment.ar_cycle <= to;
    }
    if (issued || req.ev.cycle + kLookupCycles + kSettleCycles >= from) continue;
    const uint64_t retired = earlier_writes_retired(host, req.stream);
    if (retired == kNever || retired + kSettleCycles >= from) continue;
    if (!stuck || req.stream < stuck->stream) stuck = &req;
  }
  if (stuck && held >= kHostReadTrackerCap && !busy) {
    return "busy low while " + where(host, *stuck) + " waits for a read tracker";
  }
  return {};
}

void ReferenceModel::check_log(DrainBurst& burst) {
  ++checked_.drain_logs;
  const Drain& drain = drains_[burst.drain];
  const uint64_t cycle = burst.w_cycle;
  const std::string context = "drain " + std::to_string(burst.drain + 1) + " log";
  const auto& data = burst.data;
  if (drain.gather_start == kNever) {
    fail(cycle, context + ": written before GATHER");
    return;
  }

  const uint32_t errors = log_word(data, GDV_DRAIN_LOG_WORD_ERRORS);
  const bool protect = drain.clean && (errors >> 16) == 0;
  const uint32_t flags = uint32_t(drain.log_cause_power) * GDV_DRAIN_LOG_FLAG_CAUSE_PF |
                         uint32_t(drain.log_cause_start) * GDV_DRAIN_LOG_FLAG_CAUSE_START |
                         uint32_t(drain.clean) * GDV_DRAIN_LOG_FLAG_CLEAN |
                         uint32_t(!drain.clean) * GDV_DRAIN_LOG_FLAG_TIMEOUT |
                         uint32_t(protect) * GDV_DRAIN_LOG_FLAG_PROTECTED;
  const std::pair<int, uint32_t> fixed[] = {
      {GDV_DRAIN_LOG_WORD_SIGNATURE, GDV_DRAIN_LOG_SIGNATURE},
      {GDV_DRAIN_LOG_WORD_ID, drain.log_id},
      {GDV_DRAIN_LOG_WORD_COUNT, drain.count},
      {GDV_DRAIN_LOG_WORD_FLAGS, flags},
      {GDV_DRAIN_LOG_WORD_ACK_TIME, drain.clean ? drain.ack_time : GDV_DRAIN_TIME_NONE},
      {GDV_DRAIN_LOG_WORD_QUIESCE_TIME, drain.quiesce_time},
  };
  static const char* names[] = {"signature", "log ID", "drain count", "flags", "acknowledge time", "quiesce time"};
  for (int index = 0; index < 6; ++index) {
    const uint32_t seen = log_word(data, fixed[index].first);
    if (seen != fixed[index].second) {
      fail(cycle, context + " word " + std::to_string(fixed[index].first) + " (" + names[index] + ") is " + hex(seen) +
                      ", expected " + hex(fixed[index].second));
    }
  }
  for (int word = 9; word < 16; ++word) {
    if (log_word(data, word) != 0) fail(cycle, context + " word " + std::to_string(word) + " is not zero");
  }
  const uint32_t busy_word = log_word(data, GDV_DRAIN_LOG_WORD_BUSY);
  if (busy_word >> kHosts) fail(cycle, context + " word 8 has bits above the busy bits");

  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) {
      const int entry = host * kGroups + group;
      const uint64_t from = drain.gather_start + entry;
      const uint32_t seq = log_word(data, GDV_DRAIN_LOG_WORD_SEQ(host, group));
      const std::string error = check_entry(drain, host, group, from, from + kStatusLatency, seq,
                                            (errors >> entry) & 1, (errors >> (16 + entry)) & 1);
      if (!error.empty()) {
        fail(cycle, context + " host " + std::to_string(host) + " group " + std::to_string(group) + ": " + error);
      }
    }
    const uint64_t from = drain.gather_start + uint64_t(host) * kGroups + kGroups - 1;
    const uint32_t trackers = GDV_DRAIN_LOG_TRACKERS(log_word(data, GDV_DRAIN_LOG_WORD_TRACKERS), host);
    const std::string error =
        check_host_entry(drain, host, from, from + kStatusLatency, trackers, (busy_word >> host) & 1);
    if (!error.empty()) fail(cycle, context + " host " + std::to_string(host) + ": " + error);
  }
}

// drain_ok, when the log has not been seen or was not written, from the model's own entries
int ReferenceModel::predict_ok(const Drain& drain) const {
  if (!drain.clean) return 0;
  if (drain.log_enable) {
    if (!drain.log_okay || drain.burst < 0 || bursts_[drain.burst].beats < 2) return 0;
    return (log_word(bursts_[drain.burst].data, GDV_DRAIN_LOG_WORD_ERRORS) >> 16) == 0 ? 1 : 0;
  }
  bool any_may = false;
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) {
      const uint64_t from = drain.gather_start + uint64_t(host) * kGroups + group;
      uint64_t total = 0;
      for (const Flush& flush : hosts_[host].groups[group].flushes) total += flush.handshake <= drain.t0;
      const std::set<bool> pending = error_pending_values(host, group, from, from + kStatusLatency, total);
      if (!pending.count(false)) return 0;
      any_may |= pending.count(true) != 0;
    }
  }
  return any_may ? 2 : 1;
}

}  // namespace model
}  // namespace gdv
