#include <algorithm>

#include "gdv_model.h"
#include "gdv_model_util.h"

namespace gdv {
namespace model {

namespace {

std::string burst_name(const FwBurst& burst) {
  return std::string("firmware ") + (burst.write ? "write" : "read") + " id " + hex(burst.ev.id) + " addr " +
         hex(burst.ev.addr) + " len " + std::to_string(burst.ev.len) + " accepted at " +
         std::to_string(burst.ev.cycle);
}

// The first link fall whose rise comes after the firmware handshake. A burst accepted before that rise and not
// presented on the host master by the fall is dropped. The events carry no VALID level, so a burst handshaken
// after the fall counts as presented only if it is the first handshake of its channel since the fall.
uint64_t drop_fall(const HostState& state, uint64_t accepted) {
  for (const auto& span : state.down) {
    if (span.second > accepted) return span.first;
  }
  return kNever;
}

bool forwarded_late(const HostState& state, const FwBurst& burst, uint64_t cycle, uint64_t last) {
  const uint64_t fall = drop_fall(state, burst.ev.cycle);
  return fall != kNever && cycle > fall && last != kNever && last > fall;
}

bool refused_at_accept(const HostState& state, uint64_t cycle) {
  for (const auto& span : state.down) {
    if (span.first <= cycle && cycle < span.second) return true;
  }
  return false;
}

}  // namespace

// host master

void ReferenceModel::on_host_out_aw(const AddrEvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  const std::string context = "host " + std::to_string(ev.host) + " outbound AW id " + hex(ev.id) + " addr " +
                              hex(ev.addr);
  if (ev.cycle <= reset_release_) fail(ev.cycle, context + ": issued while the block is in reset");
  const uint64_t last = state.out_aw_last;
  state.out_aw_last = ev.cycle;
  if (ev.id == kRecordId || ev.id == kMessageId) {
    const uint64_t fall = state.down.empty() ? kNever : state.down.back().first;
    if (!state.link_up && ev.cycle > fall + 1) fail(ev.cycle, context + ": record or message while the link is down");
    state.out_aw.push_back({ev, ev.id == kRecordId ? 0 : 1});
    drain_out_w(ev.host);
    return;
  }
  if (ev.id >= 0x100) {
    fail(ev.cycle, context + ": ID is neither a record, a message nor a firmware ID");
    return;
  }
  FwBurst* match = nullptr;
  for (auto& entry : fw_) {
    FwBurst& burst = entry.second;
    if (burst.write && !burst.refused && !burst.forwarded && !burst.done && burst.host == ev.host &&
        burst.ev.id == ev.id) {
      match = &burst;
      break;
    }
  }
  if (!match) {
    fail(ev.cycle, context + ": matches no firmware write to this host");
    return;
  }
  if (ev.addr != match->host_addr || ev.len != match->ev.len || ev.size != match->ev.size ||
      ev.burst != match->ev.burst) {
    fail(ev.cycle, burst_name(*match) + ": forwarded as addr " + hex(ev.addr) + " len " + std::to_string(ev.len) +
                       ", expected addr " + hex(match->host_addr));
  }
  if (forwarded_late(state, *match, ev.cycle, last)) {
    fail(ev.cycle, burst_name(*match) + ": forwarded after host " + std::to_string(ev.host) +
                       "'s link fell, although it was not presented by the fall");
  }
  for (const auto& entry : fw_) {
    const FwBurst& earlier = entry.second;
    if (earlier.id >= match->id) break;
    if (earlier.ev.id == match->ev.id && earlier.host != match->host && !earlier.done) {
      fail(ev.cycle, burst_name(*match) + ": forwarded while an earlier burst with its ID to host " +
                         std::to_string(earlier.host) + " is open");
      break;
    }
  }
  match->forwarded = true;
  state.out_aw.push_back({ev, 2});
  state.out_fw_w.push_back(match->id);
  drain_out_w(ev.host);
}

void ReferenceModel::drain_out_w(int host) {
  HostState& state = hosts_[host];
  while (!state.out_early_w.empty() && !state.out_aw.empty()) {
    const WideWEvent early = state.out_early_w.front();
    state.out_early_w.pop_front();
    out_w_beat(early);
  }
}

void ReferenceModel::on_host_out_w(const WideWEvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  if (state.out_aw.empty()) {
    state.out_early_w.push_back(ev);
    if (state.out_early_w.size() > 16) {
      fail(ev.cycle, "host " + std::to_string(ev.host) + " outbound W runs ahead of AW");
    }
    return;
  }
  out_w_beat(ev);
}

void ReferenceModel::out_w_beat(const WideWEvent& ev) {
  HostState& state = hosts_[ev.host];
  const AddrEvent aw = state.out_aw.front().first;
  const int kind = state.out_aw.front().second;
  if (kind == 0 || kind == 1) {
    state.out_aw.pop_front();
    if (kind == 0) {
      check_record(ev.host, aw, ev);
    } else {
      check_message(ev.host, aw, ev);
    }
    return;
  }
  FwBurst& burst = fw_[state.out_fw_w.front()];
  const int beat = burst.beats_out++;
  if (beat >= int(burst.w.size())) {
    fail(ev.cycle, burst_name(burst) + ": beat " + std::to_string(beat) + " forwarded before firmware sent it");
  } else {
    const WideWEvent& source = burst.w[beat];
    bool same = source.strb == ev.strb && source.last == ev.last;
    for (int byte = 0; byte < 32 && same; ++byte) {
      if ((source.strb >> byte) & 1) same = source.data[byte] == ev.data[byte];
    }
    if (!same) fail(ev.cycle, burst_name(burst) + ": beat " + std::to_string(beat) + " forwarded with other data");
  }
  if (burst.beats_out == int(burst.ev.len) + 1) {
    state.out_aw.pop_front();
    state.out_fw_w.pop_front();
  }
}

void ReferenceModel::on_host_out_b(const BEvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts || ev.id >= 0x100) return;
  for (auto& entry : fw_) {
    FwBurst& burst = entry.second;
    if (!burst.write || !burst.forwarded || burst.resp_known || burst.host != ev.host || burst.ev.id != ev.id) continue;
    burst.resp = ev.resp;
    burst.resp_known = true;
    if (ev.resp != Resp::okay) {
      out_windows_[ev.host][burst.window].en = false;
      out_fault_[ev.host] |= static_cast<uint8_t>(1u << burst.window);
      out_disable_[ev.host].push_back({ev.cycle, static_cast<uint8_t>(1u << burst.window)});
    }
    return;
  }
  fail(ev.cycle, "host " + std::to_string(ev.host) + " outbound B id " + hex(ev.id) + " for no forwarded write");
}

void ReferenceModel::on_host_out_ar(const AddrEvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  const uint64_t last = state.out_ar_last;
  state.out_ar_last = ev.cycle;
  const std::string context = "host " + std::to_string(ev.host) + " outbound AR id " + hex(ev.id) + " addr " +
                              hex(ev.addr);
  if (ev.id >= 0x100) {
    fail(ev.cycle, context + ": the bridge reads only for firmware");
    return;
  }
  for (auto& entry : fw_) {
    FwBurst& burst = entry.second;
    if (burst.write || burst.refused || burst.forwarded || burst.done || burst.host != ev.host || burst.ev.id != ev.id)
      continue;
    if (ev.addr != burst.host_addr || ev.len != burst.ev.len || ev.size != burst.ev.size ||
        ev.burst != burst.ev.burst) {
      fail(ev.cycle, burst_name(burst) + ": forwarded as addr " + hex(ev.addr) + ", expected " + hex(burst.host_addr));
    }
    if (forwarded_late(state, burst, ev.cycle, last)) {
      fail(ev.cycle, burst_name(burst) + ": forwarded after host " + std::to_string(ev.host) +
                         "'s link fell, although it was not presented by the fall");
    }
    burst.forwarded = true;
    return;
  }
  fail(ev.cycle, context + ": matches no firmware read to this host");
}

void ReferenceModel::on_host_out_r(const WideREvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts || ev.id >= 0x100) return;
  for (auto& entry : fw_) {
    FwBurst& burst = entry.second;
    if (burst.write || !burst.forwarded || burst.host != ev.host || burst.ev.id != ev.id) continue;
    if (burst.r.size() >= size_t(burst.ev.len) + 1) continue;
    burst.r.push_back(ev);
    const bool faulted = (out_fault_[ev.host] >> burst.window) & 1;
    if (ev.resp != Resp::okay && (out_windows_[ev.host][burst.window].en || !faulted)) {
      out_windows_[ev.host][burst.window].en = false;
      out_fault_[ev.host] |= static_cast<uint8_t>(1u << burst.window);
      out_disable_[ev.host].push_back({ev.cycle, static_cast<uint8_t>(1u << burst.window)});
    }
    return;
  }
  fail(ev.cycle, "host " + std::to_string(ev.host) + " outbound R id " + hex(ev.id) + " for no forwarded read");
}

// firmware slave

void ReferenceModel::fw_request(const AddrEvent& ev, bool write) {
  advance(ev.cycle);
  ++checked_.fw;
  if (ev.cycle <= reset_release_) fail(ev.cycle, "firmware request accepted while the block is in reset");
  FwBurst burst;
  burst.id = next_fw_++;
  burst.write = write;
  burst.ev = ev;
  const uint64_t page = ev.addr >> 12;
  const bool burst_ok =
      ev.burst == 1 && ev.size == 5 && (((ev.addr & ~uint64_t{31}) + uint64_t(ev.len) * 32) >> 12) == page;
  if (burst_ok) {
    for (int host = 0; host < kHosts && burst.host < 0; ++host) {
      for (int index = 0; index < kOutWindows; ++index) {
        const OutWinCfg& window = out_windows_[host][index];
        if (!window.en) continue;
        const uint64_t mask = (uint64_t{1} << window.size) - 1;
        if (((ev.addr ^ window.base) & ~mask & ((uint64_t{1} << 48) - 1) & ~uint64_t{0xFFF}) != 0) continue;
        burst.host = host;
        burst.window = index;
        burst.host_addr = (window.xlat & ~mask) | (ev.addr & mask);
        break;
      }
    }
  }
  if (burst.host < 0) {
    burst.refused = true;
    burst.resp = Resp::slverr;
    // a write refused in the same cycle as a read takes the address
    if (!out_miss_ || (write && out_miss_read_ && out_miss_cycle_ == ev.cycle)) {
      out_miss_addr_ = ev.addr;
      out_miss_cycle_ = ev.cycle;
      out_miss_read_ = !write;
    }
    out_miss_ = true;
  } else if (refused_at_accept(hosts_[burst.host], ev.cycle)) {
    burst.refused = true;
    burst.resp = Resp::slverr;
  }
  fw_[burst.id] = burst;
  if (write) {
    fw_w_order_.push_back(burst.id);
    while (!fw_early_w_.empty() && !fw_w_order_.empty()) {
      const WideWEvent early = fw_early_w_.front();
      fw_early_w_.pop_front();
      fw_w_beat(early);
    }
  }
}

void ReferenceModel::on_fw_aw(const AddrEvent& ev) { fw_request(ev, true); }
void ReferenceModel::on_fw_ar(const AddrEvent& ev) { fw_request(ev, false); }

void ReferenceModel::on_fw_w(const WideWEvent& ev) {
  advance(ev.cycle);
  if (fw_w_order_.empty()) {
    fw_early_w_.push_back(ev);
    return;
  }
  fw_w_beat(ev);
}

void ReferenceModel::fw_w_beat(const WideWEvent& ev) {
  FwBurst& burst = fw_[fw_w_order_.front()];
  burst.w.push_back(ev);
  ++burst.beats_in;
  const bool last = burst.beats_in == int(burst.ev.len) + 1;
  if (ev.last != last) fail(ev.cycle, burst_name(burst) + ": WLAST " + std::to_string(ev.last));
  if (last) {
    burst.complete = true;
    fw_w_order_.pop_front();
  }
}

void ReferenceModel::on_fw_b(const BEvent& ev) {
  advance(ev.cycle);
  FwBurst* match = nullptr;
  for (auto& entry : fw_) {
    if (entry.second.write && !entry.second.done && entry.second.ev.id == ev.id) {
      match = &entry.second;
      break;
    }
  }
  if (!match) {
    fail(ev.cycle, "firmware B id " + hex(ev.id) + " with no write open");
    return;
  }
  FwBurst& burst = *match;
  burst.done = true;
  if (!burst.complete) fail(ev.cycle, burst_name(burst) + ": B before the last W beat");
  Resp expected = burst.resp;
  if (!burst.refused && !burst.resp_known) {
    if (!burst.forwarded && burst.host >= 0 && fall_after(burst.host, burst.ev.cycle) <= ev.cycle) {
      expected = Resp::slverr;
    } else {
      fail(ev.cycle, burst_name(burst) + ": B before the host answered");
      return;
    }
  }
  if (ev.resp != expected) {
    fail(ev.cycle, burst_name(burst) + ": B " + resp_name(ev.resp) + ", expected " + resp_name(expected));
  }
}

void ReferenceModel::on_fw_r(const WideREvent& ev) {
  advance(ev.cycle);
  FwBurst* match = nullptr;
  for (auto& entry : fw_) {
    if (!entry.second.write && !entry.second.done && entry.second.ev.id == ev.id) {
      match = &entry.second;
      break;
    }
  }
  if (!match) {
    fail(ev.cycle, "firmware R id " + hex(ev.id) + " with no read open");
    return;
  }
  FwBurst& burst = *match;
  const int beat = burst.beats_returned++;
  const bool last = burst.beats_returned == int(burst.ev.len) + 1;
  if (last) burst.done = true;
  const std::string context = burst_name(burst) + " beat " + std::to_string(beat);
  if (ev.last != last) fail(ev.cycle, context + ": RLAST " + std::to_string(ev.last));
  const bool refused = burst.refused || (!burst.forwarded && burst.host >= 0 &&
                                         fall_after(burst.host, burst.ev.cycle) <= ev.cycle);
  if (refused) {
    bool zero = true;
    for (uint8_t byte : ev.data) zero &= byte == 0;
    if (ev.resp != Resp::slverr || !zero) fail(ev.cycle, context + ": expected SLVERR with zero data");
    return;
  }
  if (beat >= int(burst.r.size())) {
    fail(ev.cycle, context + ": returned before the host sent it");
    return;
  }
  const WideREvent& source = burst.r[beat];
  if (source.resp != ev.resp || source.data != ev.data || source.last != ev.last) {
    fail(ev.cycle, context + ": differs from the host's beat (" + resp_name(source.resp) + ")");
  }
}

}  // namespace model
}  // namespace gdv
