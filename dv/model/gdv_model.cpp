#include "gdv_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "gdv_model_util.h"

namespace gdv {

std::unique_ptr<Observer> make_reference_model() { return std::make_unique<model::ReferenceModel>(); }

namespace model {

ReferenceModel::ReferenceModel() {
  verbose_ = std::getenv("GDV_MODEL_VERBOSE") != nullptr;
  reset_all(0);
}

void ReferenceModel::fail(uint64_t cycle, const std::string& what) {
  ++mismatches_;
  const std::string line = "cycle " + std::to_string(cycle) + ": " + what;
  if (verbose_) std::fprintf(stderr, "model: %s\n", line.c_str());
  if (errors_.size() < 64) errors_.push_back(line);
}

std::string ReferenceModel::where(int host, const Request& request) const {
  const AddrEvent& ev = request.ev;
  return std::string("host ") + std::to_string(host) + (request.write ? " write" : " read") + " id " +
         hex(ev.id) + " addr " + hex(ev.addr) + " len " + std::to_string(ev.len) + " bar " +
         std::to_string(ev.user) + " accepted at " + std::to_string(ev.cycle) + " (serial " +
         std::to_string(ev.serial) + ")";
}

// reset and link

void ReferenceModel::reset_all(uint64_t cycle) {
  requests_.clear();
  segments_.clear();
  pending_lookup_.clear();
  mem_w_order_.clear();
  mem_early_w_.clear();
  mem_read_tracker_.clear();
  memory_.clear();
  serial_segment_.clear();
  fw_.clear();
  fw_w_order_.clear();
  fw_early_w_.clear();
  fw_b_order_.clear();
  fw_r_order_.clear();
  success_unchecked_.clear();
  for (int host = 0; host < kHosts; ++host) {
    hosts_[host] = HostState();
    HostState& state = hosts_[host];
    WinTable table{};
    state.windows.push_back({0, table});
    for (int group = 0; group < kGroups; ++group) state.groups[group] = Group();
    reset_host_registers(host, cycle);
  }
  for (Cell& cell : spad_) cell.reset(cycle, 0);
  drr_weight_.fill(1);
  out_miss_ = false;
  out_miss_addr_ = 0;
  for (auto& windows : out_windows_) windows.fill(OutWinCfg());
  out_fault_.fill(0);
  for (auto& list : out_disable_) list.clear();
}

void ReferenceModel::reset_host_registers(int host, uint64_t cycle) {
  HostState& state = hosts_[host];
  for (int bit = 0; bit < 32; ++bit) {
    state.db[bit].reset(cycle, 0);
    state.db_mask[bit].reset(cycle, 1);
  }
  for (int vector = 0; vector < kVectors; ++vector) {
    state.msix_addr_lo[vector].reset(cycle, 0);
    state.msix_addr_hi[vector].reset(cycle, 0);
    state.msix_data[vector].reset(cycle, 0);
    state.msix_mask[vector].reset(cycle, 1);
    state.pba[vector].reset(cycle, 0);
    state.obligations[vector] = Obligation();
  }
  state.mem_err.reset(cycle, 0);
  state.fault_ovf.reset(cycle, 0);
  state.fault_queue.records.clear();
  state.fault_queue.pops = 0;
  state.fault_queue.cycle = cycle;
  state.fault_pops.clear();
  state.fault_history.clear();
  state.fault_history.push_back(state.fault_queue);
  for (Group& group : state.groups) {
    group.record_lo.reset(cycle, 0);
    group.record_hi.reset(cycle, 0);
    group.coalesce.reset(cycle, 0);
  }
}

void ReferenceModel::on_reset(const ResetEvent& ev) {
  drain_reset(ev.cycle, ev.asserted);
  now_ = std::max(now_, ev.cycle);
  if (ev.asserted) {
    in_reset_ = true;
    reset_all(ev.cycle);
  } else {
    in_reset_ = false;
    reset_release_ = ev.cycle;
    reset_all(ev.cycle);
  }
}

bool ReferenceModel::link_down_at(int host, uint64_t cycle) const {
  for (const auto& span : hosts_[host].down) {
    if (span.first <= cycle && cycle <= span.second) return true;
  }
  return false;
}

uint64_t ReferenceModel::fall_after(int host, uint64_t cycle) const {
  for (const auto& span : hosts_[host].down) {
    if (span.first > cycle) return span.first;
  }
  return kNever;
}

void ReferenceModel::on_link(const LinkEvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  if (!ev.up && state.link_up) {
    state.link_up = false;
    state.down.push_back({ev.cycle, kNever});
    link_fall(ev.host, ev.cycle);
  } else if (ev.up && !state.link_up) {
    state.link_up = true;
    if (!state.down.empty()) state.down.back().second = ev.cycle;
  }
}

void ReferenceModel::link_fall(int host, uint64_t cycle) {
  HostState& state = hosts_[host];

  // flushes not yet reported complete silently
  for (int group = 0; group < kGroups; ++group) {
    Group& g = state.groups[group];
    for (uint64_t index = g.first_open; index < g.flushes.size(); ++index) {
      Flush& flush = g.flushes[index];
      if (!flush.reported) flush.stale = true;
    }
  }

  // register writes that may not have landed yet
  auto discard = [&](Cell& cell) {
    bool marked = false;
    for (CellEvent& event : cell.events) {
      if (event.host == host && refine(event).hi >= cycle) {
        event.optional = true;
        marked = true;
      }
    }
    return marked;
  };
  for (Cell& cell : spad_) discard(cell);
  for (int other = 0; other < kHosts; ++other) {
    if (other == host) continue;
    bool marked = false;
    for (Cell& cell : hosts_[other].db) marked |= discard(cell);

    // a discarded DB_SET may have been the only event behind a pending doorbell message
    if (marked) hosts_[other].obligations[kVectorDoorbell].definite = false;
  }

  // a refused access accepted before the fall may still wait in its lookup, and then it pushes no record and is
  // not counted. Without an answer there is no proof that its lookup ended first.
  for (auto& entry : requests_) {
    Request& pending = entry.second;
    if (pending.host != host || pending.link_down || pending.fault_cycle == kNever || pending.ev.cycle >= cycle)
      continue;
    const bool answered = pending.write ? pending.b_done : pending.beats_returned > 0;
    if (answered || pending.fault_cycle >= cycle) continue;
    auto counted = std::find(state.fault_cycles.begin(), state.fault_cycles.end(), pending.fault_cycle);
    if (counted == state.fault_cycles.end()) continue;
    state.fault_cycles.erase(counted);
    state.fault_maybe_cycles.push_back(pending.fault_cycle);
    pending.fault_cycle = kNever;
  }

  // records, messages and firmware bursts not yet issued are dropped
  reset_host_registers(host, cycle);
}

// lookup

const WinTable& ReferenceModel::windows_at(int host, uint64_t cycle) const {
  const auto& list = hosts_[host].windows;
  for (size_t index = list.size(); index-- > 0;) {
    if (list[index].first <= cycle) return list[index].second;
  }
  return list.front().second;
}

bool ReferenceModel::register_defined(uint32_t offset) const {
  if (offset == 0x000 || offset == 0x004 || offset == 0x010) return true;
  if (offset >= 0x020 && offset < 0x020 + 4 * kGroups) return true;
  if (offset >= 0x100 && offset < 0x100 + 0x20 * kGroups) return (offset & 0x1F) <= 0x10;
  if (offset == 0x200) return true;
  if (offset == 0x300 || offset == 0x304 || offset == 0x308 || offset == 0x30C || offset == 0x310) return true;
  if (offset >= 0x320 && offset < 0x320 + 4 * kHosts) return true;
  if (offset >= 0x400 && offset < 0x400 + 4 * kScratchpads) return true;
  if (offset >= 0x500 && offset <= 0x518) return true;
  if (offset >= 0x800 && offset < 0x800 + 0x10 * kVectors) return true;
  return offset == 0x900;
}

Lookup ReferenceModel::classify(int host, const AddrEvent& ev, bool write, const WinTable& table) const {
  (void)host;
  Lookup look;
  const bool burst_ok = ev.burst == 1 && ev.size == 5 && ev.len <= 7 &&
                        (((ev.addr & ~uint64_t{31}) + uint64_t(ev.len) * 32) >> 12) == (ev.addr >> 12);
  if (ev.user == 0) {
    const uint32_t offset = static_cast<uint32_t>(ev.addr & 0xFFF);
    if (ev.len != 0 || ev.burst != 1 || ev.size != 5 || (offset & 3) != 0 || !register_defined(offset)) {
      look.kind = Kind::fault;
      look.cause = Fault::reg;
      return look;
    }
    look.kind = Kind::reg;
    return look;
  }
  if (!burst_ok) {
    look.kind = Kind::fault;
    look.cause = Fault::burst;
    return look;
  }
  for (int index = 0; index < kWindows; ++index) {
    const WinCfg& window = table[index];
    if (!window.en || ((window.attr >> 8) & 7) != ev.user) continue;
    const uint64_t mask = (window.size >= 64) ? ~uint64_t{0} : ((uint64_t{1} << window.size) - 1);
    if (((ev.addr ^ window.base) & ~mask & ~uint64_t{0xFFF}) != 0) continue;
    const bool allowed = write ? (window.attr & 2) != 0 : (window.attr & 1) != 0;
    if (!allowed) {
      look.kind = Kind::fault;
      look.cause = Fault::perm;
      look.window = index;
      return look;
    }
    look.kind = Kind::mem;
    look.window = index;
    look.mem = ((window.xlat & ~mask) | (ev.addr & mask)) & ((uint64_t{1} << 52) - 1);
    look.group = static_cast<int>((window.attr >> 4) & 3);
    look.persistent = (window.attr & 4) != 0;
    return look;
  }
  look.kind = Kind::fault;
  look.cause = Fault::miss;
  return look;
}

void ReferenceModel::lookup_candidates(Request& request) {
  request.candidates.clear();
  const uint64_t first = request.ev.cycle;

  // the enable of cycle c is the table after the APB writes of cycles up to c - 1. A window must be enabled in
  // every cycle from first + 1 to the end of the lookup, so its enables are ANDed over those tables.
  const uint64_t known = std::max(first, std::min(now_, request.lookup_end - 1));
  WinTable table = windows_at(request.host, known);
  auto mask = [&](const WinTable& other) {
    for (int index = 0; index < kWindows; ++index) table[index].en = table[index].en && other[index].en;
  };
  mask(windows_at(request.host, first));
  for (const auto& entry : hosts_[request.host].windows) {
    if (entry.first > first && entry.first <= known) mask(entry.second);
  }
  request.candidates.push_back(classify(request.host, request.ev, request.write, table));
}

// prefer is the kind an observation showed, or -1
void ReferenceModel::resolve(Request& request, int prefer) {
  if (request.resolved) return;
  lookup_candidates(request);
  Lookup chosen = request.candidates.back();
  if (prefer >= 0) {
    for (const Lookup& look : request.candidates) {
      if (static_cast<int>(look.kind) == prefer) {
        chosen = look;
        break;
      }
    }
  }
  request.resolved = true;
  request.look = chosen;
  const uint64_t stamp = std::min(now_, request.lookup_end);

  if (request.link_down) return;
  if (chosen.kind == Kind::fault) {
    fault_push(request.host, request, stamp);
    return;
  }
  if (chosen.kind == Kind::mem) {
    build_segments(request);
    return;
  }
  if (!request.write) {
    const uint32_t offset = static_cast<uint32_t>(request.ev.addr & 0xFFF);
    if (offset >= 0x020 && offset < 0x020 + 4 * kGroups) {
      add_flush(request, static_cast<int>((offset - 0x020) / 4), 0, true, request.ev.cycle);
    }
  }
}

// a request held in the lookup by a full stream or W queue samples the enable every cycle, so a window disabled
// after the usual lookup time can still make it a miss, as long as it never reached memory and no later request
// of its host was seen past the ordering point
bool ReferenceModel::late_miss_possible(const Request& request, uint64_t by, Lookup& look) const {
  if (!request.resolved || request.look.kind != Kind::mem || request.link_down || request.dropped) return false;
  for (uint64_t id : request.segments) {
    auto found = segments_.find(id);
    if (found != segments_.end() && (found->second.issued || found->second.ar_seen)) return false;
  }
  const uint64_t overtaken = horizon_after(request.host, request.stream, false);
  for (const auto& entry : hosts_[request.host].windows) {
    if (entry.first < request.lookup_end || entry.first > by || entry.first >= overtaken) continue;
    const Lookup candidate = classify(request.host, request.ev, request.write, entry.second);
    if (candidate.kind == Kind::fault) {
      look = candidate;
      return true;
    }
  }
  return false;
}

void ReferenceModel::late_miss(Request& request, const Lookup& look, uint64_t cycle) {
  HostState& state = hosts_[request.host];
  std::set<int> groups;
  for (uint64_t id : request.segments) {
    Segment& segment = segments_[id];
    if (segment.write) {
      segment.b_cycle = cycle;
      segment.b_resp = Resp::okay;
      segment.issued = true;
    } else {
      segment.done_cycle = cycle;
    }
    if (!segment.write || !segment.persistent) continue;
    Group& group = state.groups[segment.group];
    auto drop = [&](std::vector<uint64_t>& list) { list.erase(std::remove(list.begin(), list.end(), id), list.end()); };
    drop(group.open_writes);
    for (Flush& flush : group.flushes) drop(flush.writes);
    groups.insert(segment.group);
  }
  request.look = look;
  if (request.write) request.b_resp = Resp::slverr;
  fault_push(request.host, request, cycle);
  for (int group : groups) update_flush_ready(request.host, group);
}

void ReferenceModel::advance(uint64_t cycle) {
  drain_advance(cycle);
  if (cycle > now_) now_ = cycle;
  while (!pending_lookup_.empty()) {
    Request* pending = request(pending_lookup_.front());
    if (pending && !pending->resolved) {
      if (pending->lookup_end >= now_) break;
      lookup_candidates(*pending);
      bool same_kind = true;
      for (const Lookup& look : pending->candidates) same_kind &= look.kind == pending->candidates[0].kind;
      // an enable changed during the lookup, so the response picks the outcome
      if (same_kind) resolve(*pending, -1);
    }
    pending_lookup_.pop_front();
  }
}

Request* ReferenceModel::request(uint64_t id) {
  auto found = requests_.find(id);
  return found == requests_.end() ? nullptr : &found->second;
}

void ReferenceModel::build_segments(Request& request) {
  const uint64_t start = request.look.mem & ~uint64_t{31};
  const uint64_t end = start + (uint64_t(request.ev.len) + 1) * 32;
  uint64_t first = start;
  while (first < end) {
    const uint64_t block_end = (first | 0xFF) + 1;
    const uint64_t last = std::min(end, block_end);
    Segment segment;
    segment.id = next_segment_++;
    segment.host = request.host;
    segment.request = request.id;
    segment.stream = request.stream;
    segment.write = request.write;
    segment.first = first;
    segment.end = last;
    segment.row_addr = first & ~uint64_t{63};
    segment.rows = static_cast<int>(((last - 1) >> 6) - (first >> 6) + 1);
    segment.window = request.look.window;
    segment.group = request.look.group;
    segment.persistent = request.look.persistent;
    segment.lookup_cycle = request.ev.cycle;
    if (request.write) {
      segment.data.assign(segment.rows * 64, 0);
      segment.strobe.assign(segment.rows * 64, 0);
    } else {
      segment.rresp.assign(segment.rows, Resp::okay);
      segment.rdata.assign(segment.rows * 64, 0);
    }
    request.segments.push_back(segment.id);
    std::vector<uint64_t>& busy = hosts_[request.host].busy[segment.window];
    busy.push_back(segment.id);
    if (busy.size() > 512) prune_busy(request.host, segment.window);
    segments_[segment.id] = segment;
    if (request.write) {
      HostState& state = hosts_[request.host];
      state.write_segments.push_back(segment.id);
      if (segment.persistent) assign_epoch(segments_[segment.id]);
    }
    first = last;
  }
}

// host slave

void ReferenceModel::on_host_in_aw(const AddrEvent& ev) {
  advance(ev.cycle);
  if (ev.cycle <= reset_release_) fail(ev.cycle, "host AW accepted while the block is in reset");
  if (ev.host < 0 || ev.host >= kHosts) return;
  check_refused(ev, "AW");
  HostState& state = hosts_[ev.host];
  Request request;
  request.id = next_request_++;
  request.host = ev.host;
  request.stream = state.next_stream++;
  request.write = true;
  request.ev = ev;
  request.link_down = link_down_at(ev.host, ev.cycle);
  request.lookup_end = ev.cycle + kLookupCycles;
  state.last_aw_cycle = ev.cycle;
  request.offset = static_cast<uint32_t>(ev.addr & 0xFFF);
  const size_t bytes = (size_t(ev.len) + 1) * 32;
  request.data.assign(bytes, 0);
  request.strobe.assign(bytes, 0);
  const uint64_t id = request.id;
  requests_[id] = request;
  state.aw_waiting_w.push_back(id);
  state.b_order.push_back(id);
  state.mem_writes.push_back(id);
  if (!request.link_down) {
    if (ev.user == 0) {
      resolve(requests_[id], -1);
    } else {
      pending_lookup_.push_back(id);
    }
  }
  while (!state.early_w.empty() && !state.aw_waiting_w.empty()) {
    WideWEvent beat = state.early_w.front();
    state.early_w.pop_front();
    attach_w(ev.host, beat);
  }
}

void ReferenceModel::on_host_in_w(const WideWEvent& ev) {
  advance(ev.cycle);
  if (ev.cycle <= reset_release_) fail(ev.cycle, "host W accepted while the block is in reset");
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  if (state.aw_waiting_w.empty()) {
    state.early_w.push_back(ev);
    return;
  }
  attach_w(ev.host, ev);
}

void ReferenceModel::attach_w(int host, const WideWEvent& ev) {
  HostState& state = hosts_[host];
  Request* req = request(state.aw_waiting_w.front());
  if (!req) return;
  const int beat = req->beats_seen++;
  for (int byte = 0; byte < 32; ++byte) {
    req->data[beat * 32 + byte] = ev.data[byte];
    req->strobe[beat * 32 + byte] = (ev.strb >> byte) & 1;
  }
  const bool last = req->beats_seen == int(req->ev.len) + 1;
  if (ev.last != last) {
    fail(ev.cycle, where(host, *req) + ": WLAST " + std::to_string(ev.last) + " on beat " + std::to_string(beat));
  }
  if (last) {
    state.aw_waiting_w.pop_front();
    write_complete(*req, ev.cycle);
  }
}

void ReferenceModel::write_complete(Request& request, uint64_t cycle) {
  request.complete = true;
  request.last_w_cycle = cycle;
  const int host = request.host;
  if (request.link_down) {
    request.b_resp = Resp::slverr;
    return;
  }
  const bool fell = fall_after(host, request.ev.cycle) <= cycle;
  if (!request.resolved) {
    lookup_candidates(request);
    bool ambiguous = request.candidates.size() > 1;
    if (!ambiguous || fell) resolve(request, -1);
  }
  if (fell) {
    request.dropped = true;
    request.b_resp = Resp::slverr;
    if (request.resolved && request.look.kind == Kind::mem) {
      const uint64_t fall = fall_after(host, request.ev.cycle);
      for (uint64_t id : request.segments) {
        Segment& segment = segments_[id];
        segment.dropped = true;
        if (segment.persistent) {
          hosts_[host].groups[segment.group].errors.push_back({fall, kNever});
          if (segment.flush >= 0) hosts_[host].groups[segment.group].flushes[segment.flush].epoch_error = true;
          update_flush_ready(host, segment.group);
        }
      }
    }
    return;
  }
  if (!request.resolved) {
    // an enable changed during the lookup, so B decides
    request.b_resp = Resp::okay;
    return;
  }
  switch (request.look.kind) {
    case Kind::fault:
      request.b_resp = Resp::slverr;
      break;
    case Kind::mem: {
      request.b_resp = Resp::okay;
      for (uint64_t id : request.segments) {
        Segment& segment = segments_[id];
        segment.last_w_cycle = cycle;
        const uint64_t start = request.look.mem & ~uint64_t{31};
        for (uint64_t addr = segment.first; addr < segment.end; ++addr) {
          const size_t from = addr - start;
          const size_t to = addr - segment.row_addr;
          segment.data[to] = request.data[from];
          segment.strobe[to] = request.strobe[from];
        }
      }
      break;
    }
    case Kind::reg: {
      const int lane = static_cast<int>((request.ev.addr >> 2) & 7);
      bool strobes = true;
      for (int byte = 0; byte < 4; ++byte) strobes &= request.strobe[lane * 4 + byte] != 0;
      if (!strobes) {
        request.b_resp = Resp::slverr;
        request.look.kind = Kind::fault;
        request.look.cause = Fault::reg;
        fault_push(host, request, cycle);
        break;
      }
      request.b_resp = Resp::okay;
      request.wdata = uint32_t(request.data[lane * 4]) | uint32_t(request.data[lane * 4 + 1]) << 8 |
                      uint32_t(request.data[lane * 4 + 2]) << 16 | uint32_t(request.data[lane * 4 + 3]) << 24;
      host_register_write(request, cycle);
      break;
    }
  }
}

void ReferenceModel::on_host_in_b(const BEvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  ++checked_.host_b;
  if (state.b_order.empty()) {
    fail(ev.cycle, "host " + std::to_string(ev.host) + " B id " + hex(ev.id) + " with no write outstanding");
    return;
  }
  Request* req = request(state.b_order.front());
  state.b_order.pop_front();
  if (!req) return;
  if (!req->complete || req->last_w_cycle >= ev.cycle) {
    fail(ev.cycle, where(ev.host, *req) + ": B before the last W beat was accepted");
  }
  if (!req->resolved && !req->link_down && !req->dropped) {
    resolve(*req, ev.resp == Resp::okay ? (req->ev.user == 0 ? int(Kind::reg) : int(Kind::mem))
                                         : int(Kind::fault));
    write_complete(*req, req->last_w_cycle);
  }
  if (ev.id != req->ev.id) {
    fail(ev.cycle, where(ev.host, *req) + ": B id " + hex(ev.id) + ", expected " + hex(req->ev.id) +
                       " (B returns in AW order)");
  }
  Lookup late;
  if (ev.resp == Resp::slverr && req->b_resp == Resp::okay && late_miss_possible(*req, ev.cycle, late)) {
    late_miss(*req, late, ev.cycle);
  }
  if (ev.resp != req->b_resp) {
    fail(ev.cycle, where(ev.host, *req) + ": B " + resp_name(ev.resp) + ", expected " + resp_name(req->b_resp));
  }
  req->b_done = true;
  finish_request(*req);
}

void ReferenceModel::on_host_in_ar(const AddrEvent& ev) {
  advance(ev.cycle);
  if (ev.cycle <= reset_release_) fail(ev.cycle, "host AR accepted while the block is in reset");
  if (ev.host < 0 || ev.host >= kHosts) return;
  check_refused(ev, "AR");
  HostState& state = hosts_[ev.host];
  if (state.reads.size() >= size_t(kRdSlots)) {
    fail(ev.cycle, "host " + std::to_string(ev.host) + " AR accepted with " + std::to_string(kRdSlots) +
                       " reads outstanding");
  }
  Request request;
  request.id = next_request_++;
  request.host = ev.host;
  request.stream = state.next_stream++;
  request.write = false;
  request.ev = ev;
  request.link_down = link_down_at(ev.host, ev.cycle);
  request.lookup_end = ev.cycle + kLookupCycles + (state.last_aw_cycle == ev.cycle ? 1 : 0);
  request.offset = static_cast<uint32_t>(ev.addr & 0xFFF);
  const uint64_t id = request.id;
  requests_[id] = request;
  state.reads.push_back(id);
  if (!request.link_down) {
    if (ev.user == 0) {
      resolve(requests_[id], -1);
    } else {
      pending_lookup_.push_back(id);
    }
  }
}

void ReferenceModel::on_host_in_r(const WideREvent& ev) {
  advance(ev.cycle);
  if (ev.host < 0 || ev.host >= kHosts) return;
  HostState& state = hosts_[ev.host];
  ++checked_.host_r;
  Request* req = nullptr;
  for (uint64_t id : state.reads) {
    Request* candidate = request(id);
    if (candidate && candidate->ev.id == ev.id) {
      req = candidate;
      break;
    }
  }
  if (!req) {
    fail(ev.cycle, "host " + std::to_string(ev.host) + " R id " + hex(ev.id) + " with no read outstanding");
    return;
  }
  check_read_beat(*req, ev);
  if (req->beats_returned == int(req->ev.len) + 1) {
    state.reads.erase(std::find(state.reads.begin(), state.reads.end(), req->id));
    finish_request(*req);
  }
}

void ReferenceModel::check_read_beat(Request& req, const WideREvent& ev) {
  const int beat = req.beats_returned++;
  const bool last = req.beats_returned == int(req.ev.len) + 1;
  const std::string context = where(req.host, req) + " beat " + std::to_string(beat);
  if (ev.last != last) fail(ev.cycle, context + ": RLAST " + std::to_string(ev.last));

  auto expect_error = [&](const char* why) {
    if (ev.resp != Resp::slverr) {
      fail(ev.cycle, context + ": " + resp_name(ev.resp) + ", expected SLVERR (" + why + ")");
    }
    for (int byte = 0; byte < 32; ++byte) {
      if (ev.data[byte] != 0) {
        fail(ev.cycle, context + ": data not zero on an error beat (" + why + ")");
        break;
      }
    }
  };

  if (req.link_down) return expect_error("link down at acceptance");
  const uint64_t fall = fall_after(req.host, req.ev.cycle);
  if (fall <= ev.cycle) {
    // the beat already presented at the fall keeps its value, and only the first beat after it can be that one
    HostState& state = hosts_[req.host];
    const bool held = state.r_held_fall != fall && ev.resp == Resp::okay;
    state.r_held_fall = fall;
    if (!held) {
      if (!req.resolved) resolve(req, -1);
      return expect_error("link fell while the read was open");
    }
  }
  if (!req.resolved) resolve(req, ev.resp == Resp::okay ? int(req.ev.user == 0 ? Kind::reg : Kind::mem)
                                                       : int(Kind::fault));
  Lookup late;
  if (beat == 0 && ev.resp == Resp::slverr && late_miss_possible(req, ev.cycle, late)) late_miss(req, late, ev.cycle);
  switch (req.look.kind) {
    case Kind::fault:
      return expect_error("refused access");
    case Kind::reg:
      return check_register_read(req, ev);
    case Kind::mem:
      return check_mem_read_beat(req, ev, beat);
  }
}

void ReferenceModel::check_mem_read_beat(Request& req, const WideREvent& ev, int beat) {
  const uint64_t addr = (req.look.mem & ~uint64_t{31}) + uint64_t(beat) * 32;
  Segment* segment = nullptr;
  for (uint64_t id : req.segments) {
    Segment& candidate = segments_[id];
    if (candidate.first <= addr && addr < candidate.end) segment = &candidate;
  }
  const std::string context = where(req.host, req) + " beat " + std::to_string(beat) + " (memory " + hex(addr) + ")";
  if (!segment) {
    fail(ev.cycle, context + ": no segment covers the beat");
    return;
  }
  const int row = static_cast<int>((addr - segment->row_addr) >> 6);
  if (!segment->ar_seen || segment->rows_read <= row) {
    // reads of one line may issue in either order, so take the data of a twin that has not been used yet
    Segment* twin = nullptr;
    for (uint64_t id : hosts_[req.host].reads) {
      Request* other = request(id);
      if (!other || other->id == req.id || !other->resolved || other->look.kind != Kind::mem) continue;
      for (uint64_t other_id : other->segments) {
        Segment& candidate = segments_[other_id];
        if (candidate.row_addr == segment->row_addr && candidate.rows == segment->rows && candidate.ar_seen &&
            candidate.rows_read > row && candidate.host_beats == 0 && !twin) {
          twin = &candidate;
        }
      }
    }
    if (!twin) {
      fail(ev.cycle, context + ": returned before its memory data arrived");
      return;
    }
    std::swap(segment->ar_seen, twin->ar_seen);
    std::swap(segment->ar_cycle, twin->ar_cycle);
    std::swap(segment->tracker, twin->tracker);
    std::swap(segment->rows_read, twin->rows_read);
    std::swap(segment->rdata, twin->rdata);
    std::swap(segment->rresp, twin->rresp);
    for (Segment* moved : {segment, twin}) {
      auto open = mem_read_tracker_.find(moved->tracker);
      if (moved->ar_seen && open != mem_read_tracker_.end() &&
          (open->second == segment->id || open->second == twin->id)) {
        open->second = moved->id;
      }
    }
  }
  ++segment->host_beats;
  if (addr + 32 >= segment->end) segment->done_cycle = ev.cycle;
  const Resp expected = segment->rresp[row];
  if (ev.resp != expected) {
    fail(ev.cycle, context + ": " + resp_name(ev.resp) + ", expected " + resp_name(expected));
    return;
  }
  if (expected != Resp::okay) return;

  // earlier writes of the host to these bytes must have reached memory; writes retire in order
  const HostState& state = hosts_[req.host];
  for (size_t index = state.write_segments.size(); index-- > 0;) {
    auto found = segments_.find(state.write_segments[index]);
    if (found == segments_.end()) continue;
    const Segment& earlier = found->second;
    if (earlier.b_cycle != kNever) break;
    if (earlier.stream >= req.stream || earlier.dropped) continue;
    if (earlier.end <= addr || addr + 32 <= earlier.first) continue;
    for (uint64_t at = std::max(addr, earlier.first); at < std::min(addr + 32, earlier.end); ++at) {
      const uint64_t offset = at - earlier.row_addr;
      if (earlier.strobe[offset] && earlier.rows_written <= int(offset >> 6)) {
        fail(ev.cycle, context + ": returned before the host's earlier write to " + hex(at) + " reached memory");
        return;
      }
    }
  }

  for (int byte = 0; byte < 32; ++byte) {
    const uint64_t at = addr + byte;
    const uint8_t fabric = segment->rdata[at - segment->row_addr];
    if (ev.data[byte] != fabric) {
      fail(ev.cycle, context + ": byte " + std::to_string(byte) + " is " + hex(ev.data[byte]) +
                         " but memory returned " + hex(fabric));
      return;
    }
    const std::vector<uint8_t> allowed = allowed_bytes(req.host, req.stream, at, req.ev.cycle, ev.cycle);
    if (std::find(allowed.begin(), allowed.end(), ev.data[byte]) == allowed.end()) {
      std::string values;
      for (uint8_t value : allowed) values += " " + hex(value);
      fail(ev.cycle, context + ": byte " + std::to_string(byte) + " is " + hex(ev.data[byte]) + ", allowed" + values);
      return;
    }
  }
}

void ReferenceModel::finish_request(Request& req) {
  const bool done = req.write ? req.b_done : req.beats_returned == int(req.ev.len) + 1;
  if (!done) return;
  if (!req.resolved && !req.link_down) return;
  // a write stays until its segments have left on the memory port
  if (req.write && !req.link_down && !req.dropped && req.look.kind == Kind::mem) {
    for (uint64_t id : req.segments) {
      if (!segments_[id].issued) return;
    }
  }
  requests_.erase(req.id);
}

// memory port

std::vector<uint8_t> ReferenceModel::allowed_bytes(int host, uint64_t stream, uint64_t addr, uint64_t from,
                                                   uint64_t to) const {
  std::vector<uint8_t> allowed;
  const uint8_t initial = fabric_initial_byte(addr);
  auto line = memory_.find(addr >> 6);
  if (line == memory_.end() || line->second[addr & 63].empty()) {
    allowed.push_back(initial);
    return allowed;
  }
  const std::vector<Version>& versions = line->second[addr & 63];
  auto segment_of = [&](const Version& version) -> const Segment* {
    auto found = segments_.find(version.segment);
    return found == segments_.end() ? nullptr : &found->second;
  };
  // a write that got an error B may or may not have changed memory
  auto failed = [&](const Version& version) {
    const Segment* segment = segment_of(version);
    return segment && segment->b_cycle != kNever && segment->b_resp != Resp::okay;
  };
  auto applied = [&](const Version& version) {
    const Segment* segment = segment_of(version);
    return segment ? segment->b_cycle : 0;
  };

  // position 0 is the value before the first kept version
  size_t low = 0;
  size_t high = 0;
  for (size_t index = 0; index < versions.size(); ++index) {
    const Version& version = versions[index];
    if (!failed(version)) {
      if (applied(version) <= from) low = index + 1;
      if (version.host == host && version.stream < stream) low = std::max(low, index + 1);
    }
    if (version.w_cycle <= to) high = index + 1;
  }
  if (low > high) high = low;
  auto add = [&](uint8_t value) {
    if (std::find(allowed.begin(), allowed.end(), value) == allowed.end()) allowed.push_back(value);
  };
  for (size_t position = low; position <= high; ++position) {
    size_t back = position;
    while (true) {
      add(back == 0 ? initial : versions[back - 1].value);
      if (back == 0 || !failed(versions[back - 1])) break;
      --back;
    }
  }
  return allowed;
}

void ReferenceModel::on_mem_aw(const AddrEvent& ev) {
  advance(ev.cycle);
  ++checked_.mem_aw;
  if (ev.cycle <= reset_release_) fail(ev.cycle, "memory AW issued while the block is in reset");
  const std::string context = "memory AW id " + hex(ev.id) + " addr " + hex(ev.addr) + " len " +
                              std::to_string(ev.len) + " (serial " + std::to_string(ev.serial) + ")";
  if (ev.id >= uint32_t(kHosts)) {
    fail(ev.cycle, context + ": AWID is not a host number");
    return;
  }
  HostState& state = hosts_[ev.id];
  Segment* segment = nullptr;
  while (!state.mem_writes.empty()) {
    Request* req = request(state.mem_writes.front());
    if (!req) {
      state.mem_writes.pop_front();
      continue;
    }
    if (req->link_down || req->dropped) {
      state.mem_writes.pop_front();
      continue;
    }
    if (!req->complete) break;
    if (!req->resolved) {
      resolve(*req, int(Kind::mem));
      write_complete(*req, req->last_w_cycle);
    }
    if (req->look.kind != Kind::mem) {
      state.mem_writes.pop_front();
      continue;
    }
    for (uint64_t id : req->segments) {
      if (!segments_[id].issued) {
        segment = &segments_[id];
        break;
      }
    }
    if (segment) break;
    state.mem_writes.pop_front();
    finish_request(*req);
  }
  if (!segment) {
    fail(ev.cycle, context + ": no write of host " + std::to_string(ev.id) + " is ready to issue");
    return;
  }
  const std::string expected = " (expected addr " + hex(segment->row_addr) + " len " +
                               std::to_string(segment->rows - 1) + " persistent " +
                               std::to_string(segment->persistent) + " for the host's next write in order)";
  if (ev.addr != segment->row_addr || ev.len != segment->rows - 1 || ev.size != 6 || ev.burst != 1 ||
      ev.user != (segment->persistent ? 1 : 0)) {
    fail(ev.cycle, context + " size " + std::to_string(ev.size) + " burst " + std::to_string(ev.burst) +
                       " user " + std::to_string(ev.user) + expected);
  }
  if (ev.cycle <= segment->last_w_cycle) {
    fail(ev.cycle, context + ": issued before the last W beat of its host burst was accepted");
  }
  segment->issued = true;
  segment->aw_cycle = ev.cycle;
  segment->aw_serial = ev.serial;
  serial_segment_[ev.serial] = segment->id;
  mem_w_order_.push_back(segment->id);
  state.mem_outstanding.push_back(segment->id);
  while (!mem_early_w_.empty() && !mem_w_order_.empty()) {
    const MemWEvent early = mem_early_w_.front();
    mem_early_w_.pop_front();
    mem_w_row(early);
  }
  note_horizon(segment->host, segment->stream, ev.cycle, false);
  Request* owner = request(segment->request);
  if (owner && owner->b_done) {
    bool all = true;
    for (uint64_t id : owner->segments) all &= segments_[id].issued;
    if (all) {
      state.mem_writes.pop_front();
      finish_request(*owner);
    }
  }
}

void ReferenceModel::on_mem_w(const MemWEvent& ev) {
  advance(ev.cycle);
  if (mem_w_order_.empty()) {
    // AXI lets W lead its AW; the beat is checked once the AW arrives
    mem_early_w_.push_back(ev);
    if (mem_early_w_.size() > 64) fail(ev.cycle, "memory W beats run more than 64 ahead of their AW");
    return;
  }
  mem_w_row(ev);
}

void ReferenceModel::mem_w_row(const MemWEvent& ev) {
  Segment& segment = segments_[mem_w_order_.front()];
  const int row = segment.rows_written++;
  const std::string context = "memory W row " + std::to_string(row) + " of host " + std::to_string(segment.host) +
                              " write to " + hex(segment.row_addr);
  const bool last = segment.rows_written == segment.rows;
  if (ev.last != last) fail(ev.cycle, context + ": WLAST " + std::to_string(ev.last));
  uint64_t strobe = 0;
  for (int byte = 0; byte < 64; ++byte) {
    if (segment.strobe[row * 64 + byte]) strobe |= uint64_t{1} << byte;
  }
  if (ev.strb != strobe) {
    fail(ev.cycle, context + ": strobes " + hex(ev.strb) + ", expected " + hex(strobe));
  }
  for (int byte = 0; byte < 64; ++byte) {
    if (!segment.strobe[row * 64 + byte]) continue;
    if (ev.data[byte] != segment.data[row * 64 + byte]) {
      fail(ev.cycle, context + ": byte " + std::to_string(byte) + " is " + hex(ev.data[byte]) + ", expected " +
                         hex(segment.data[row * 64 + byte]));
      break;
    }
  }
  const uint64_t line = (segment.row_addr >> 6) + row;
  auto& versions = memory_[line];
  const uint64_t floor = oldest_open_read();
  for (int byte = 0; byte < 64; ++byte) {
    if (!segment.strobe[row * 64 + byte]) continue;
    Version version;
    version.value = segment.data[row * 64 + byte];
    version.w_cycle = ev.cycle;
    version.segment = segment.id;
    version.host = segment.host;
    version.stream = segment.stream;
    std::vector<Version>& history = versions[byte];
    history.push_back(version);

    // keep the newest version that every open read must see, and what came after it
    if (history.size() > 4) {
      size_t pivot = 0;
      for (size_t index = 0; index + 1 < history.size(); ++index) {
        auto found = segments_.find(history[index].segment);
        const uint64_t applied = found == segments_.end() ? 0 : found->second.b_cycle;
        if (applied <= floor) pivot = index;
      }
      if (pivot > 0) history.erase(history.begin(), history.begin() + pivot);
    }
  }
  if (last) {
    mem_w_order_.pop_front();
    segment.data.clear();
    segment.data.shrink_to_fit();
  }
}

uint64_t ReferenceModel::oldest_open_read() const {
  uint64_t oldest = now_;
  for (const HostState& state : hosts_) {
    for (uint64_t id : state.reads) {
      auto found = requests_.find(id);
      if (found != requests_.end()) oldest = std::min(oldest, found->second.ev.cycle);
    }
  }
  return oldest;
}

void ReferenceModel::on_mem_b(const BEvent& ev) {
  advance(ev.cycle);
  if (ev.id >= uint32_t(kHosts)) {
    fail(ev.cycle, "memory B id " + hex(ev.id) + " is not a host number");
    return;
  }
  HostState& state = hosts_[ev.id];
  if (state.mem_outstanding.empty()) {
    fail(ev.cycle, "memory B for host " + std::to_string(ev.id) + " with no write outstanding");
    return;
  }
  Segment& segment = segments_[state.mem_outstanding.front()];
  state.mem_outstanding.pop_front();
  if (segment.rows_written < segment.rows) {
    fail(ev.cycle, "memory B for host " + std::to_string(ev.id) + " write to " + hex(segment.row_addr) +
                       " before its W rows were sent");
  }
  retire_segment(segment, ev.cycle, ev.resp);
}

void ReferenceModel::retire_segment(Segment& segment, uint64_t cycle, Resp resp) {
  segment.b_cycle = cycle;
  segment.b_resp = resp;
  HostState& state = hosts_[segment.host];
  if (resp != Resp::okay) {
    state.mem_err_cycles.push_back(cycle);
    if (segment.persistent) {
      Group& group = state.groups[segment.group];
      group.errors.push_back({cycle, cycle});
      if (segment.flush >= 0) group.flushes[segment.flush].epoch_error = true;
    } else {
      cell_hw(state.mem_err, cycle, cycle, 1);
    }
  }
  if (segment.persistent) update_flush_ready(segment.host, segment.group);
}

void ReferenceModel::on_mem_ar(const AddrEvent& ev) {
  advance(ev.cycle);
  ++checked_.mem_ar;
  const std::string context = "memory AR id " + hex(ev.id) + " addr " + hex(ev.addr) + " len " +
                              std::to_string(ev.len);
  if (ev.size != 6 || ev.burst != 1) fail(ev.cycle, context + ": size or burst not 6 and INCR");
  if (mem_read_tracker_.count(ev.id)) fail(ev.cycle, context + ": ARID already in use by an open read");

  // oldest open read segment of any host with this address and length
  Segment* match = nullptr;
  for (int host = 0; host < kHosts && !match; ++host) {
    for (uint64_t id : hosts_[host].reads) {
      Request* req = request(id);
      if (!req || req->link_down) continue;
      if (!req->resolved) {
        lookup_candidates(*req);
        bool could = false;
        for (const Lookup& look : req->candidates) could |= look.kind == Kind::mem;
        if (!could) continue;
        resolve(*req, int(Kind::mem));
      }
      if (req->look.kind != Kind::mem) continue;
      for (uint64_t seg_id : req->segments) {
        Segment& segment = segments_[seg_id];
        if (segment.ar_seen || segment.row_addr != ev.addr || segment.rows - 1 != ev.len) continue;
        if (!match || segment.id < match->id) match = &segment;
      }
    }
  }
  // a read answered with SLVERR at a link-down may still be issued, and its data is discarded
  if (!match) {
    for (auto& entry : segments_) {
      Segment& segment = entry.second;
      if (segment.write || segment.ar_seen || segment.row_addr != ev.addr || segment.rows - 1 != ev.len) continue;
      if (fall_after(segment.host, segment.lookup_cycle) > ev.cycle) continue;
      if (!match || segment.id < match->id) match = &segment;
    }
  }
  if (!match) {
    fail(ev.cycle, context + ": matches no open host read");
    return;
  }
  match->ar_seen = true;
  match->ar_cycle = ev.cycle;
  match->tracker = ev.id;
  mem_read_tracker_[ev.id] = match->id;
  note_horizon(match->host, match->stream, ev.cycle, false);
}

void ReferenceModel::on_mem_r(const MemREvent& ev) {
  advance(ev.cycle);
  auto found = mem_read_tracker_.find(ev.id);
  if (found == mem_read_tracker_.end()) {
    fail(ev.cycle, "memory R id " + hex(ev.id) + " for no open memory read");
    return;
  }
  Segment& segment = segments_[found->second];
  const int row = segment.rows_read++;
  if (row >= segment.rows) {
    fail(ev.cycle, "memory R id " + hex(ev.id) + ": more beats than requested");
    return;
  }
  for (int byte = 0; byte < 64; ++byte) segment.rdata[row * 64 + byte] = ev.data[byte];
  segment.rresp[row] = ev.resp;
  if (segment.rows_read == segment.rows) mem_read_tracker_.erase(found);
}

uint64_t ReferenceModel::earlier_writes_retired(int host, uint64_t stream) const {
  const HostState& state = hosts_[host];
  for (size_t index = state.write_segments.size(); index-- > 0;) {
    auto found = segments_.find(state.write_segments[index]);
    if (found == segments_.end()) continue;
    const Segment& segment = found->second;
    if (segment.stream >= stream) continue;
    if (segment.dropped) {
      const uint64_t fall = fall_after(host, segment.lookup_cycle);
      return fall;
    }
    return segment.b_cycle;
  }
  return 0;
}

void ReferenceModel::note_horizon(int host, uint64_t stream, uint64_t cycle, bool register_read) {
  auto add = [&](std::vector<std::pair<uint64_t, uint64_t>>& list) {
    if (list.empty() || stream > list.back().first) list.push_back({stream, cycle});
  };
  add(hosts_[host].horizon);
  if (register_read) add(hosts_[host].reg_horizon);
}

uint64_t ReferenceModel::horizon_after(int host, uint64_t stream, bool registers_only) const {
  const auto& list = registers_only ? hosts_[host].reg_horizon : hosts_[host].horizon;
  auto found = std::upper_bound(list.begin(), list.end(), std::make_pair(stream, kNever));
  return found == list.end() ? kNever : found->second;
}

// snapshot and end of test

void ReferenceModel::on_snapshot(const SnapshotEvent& ev) {
  advance(ev.cycle);
  if (!ev.image) return;
  for (const auto& entry : success_unchecked_) {
    const int host = entry.first;
    const int group_index = entry.second.first;
    Group& group = hosts_[host].groups[group_index];
    for (uint64_t index = 0; index <= entry.second.second && index < group.flushes.size(); ++index) {
      Flush& flush = group.flushes[index];
      if (flush.snapshot_checked) continue;
      flush.snapshot_checked = true;
      for (uint64_t id : flush.writes) {
        auto found = segments_.find(id);
        if (found == segments_.end()) continue;
        const Segment& segment = found->second;
        if (segment.dropped || segment.b_resp != Resp::okay || segment.b_cycle == kNever) continue;
        ++checked_.snapshot_writes;
        for (size_t offset = 0; offset < segment.strobe.size(); ++offset) {
          if (!segment.strobe[offset]) continue;
          const uint64_t addr = segment.row_addr + offset;
          uint8_t value = 0;
          uint64_t writer = 0;
          const std::string context = "snapshot: host " + std::to_string(host) + " group " +
                                      std::to_string(group_index) + " sequence " + std::to_string(flush.seq) +
                                      " reported success, but memory byte " + hex(addr) + " of the write issued at " +
                                      std::to_string(segment.aw_cycle);
          if (!ev.image->read(addr, &value, &writer)) {
            fail(ev.cycle, context + " is not in the image");
            break;
          }
          if (writer == segment.aw_serial) continue;
          auto other = serial_segment_.find(writer);
          if (other == serial_segment_.end()) continue;
          const Segment& later = segments_[other->second];
          if (later.host == segment.host ? later.stream < segment.stream : later.b_cycle < segment.aw_cycle) {
            fail(ev.cycle, context + " holds an older write (memory AW serial " + std::to_string(writer) + ")");
            break;
          }
        }
      }
    }
  }
  success_unchecked_.clear();
}

void ReferenceModel::on_end(uint64_t cycle) {
  drain_advance(cycle);
  drain_frozen_ = true;
  advance(cycle + kLookupCycles + 1);
  for (int host = 0; host < kHosts; ++host) {
    HostState& state = hosts_[host];
    const std::string name = "end of test: host " + std::to_string(host);
    if (!state.b_order.empty()) {
      fail(cycle, name + " has " + std::to_string(state.b_order.size()) + " writes without B");
    }
    if (!state.reads.empty()) fail(cycle, name + " has " + std::to_string(state.reads.size()) + " reads unanswered");
    if (!state.mem_outstanding.empty()) {
      fail(cycle, name + " has " + std::to_string(state.mem_outstanding.size()) + " memory writes without B");
    }
    if (host == 0 && !mem_early_w_.empty()) fail(cycle, "end of test: memory W beats never matched by an AW");
    for (uint64_t id : state.mem_writes) {
      Request* req = request(id);
      if (!req || req->link_down || req->dropped || !req->resolved || req->look.kind != Kind::mem) continue;
      for (uint64_t seg : req->segments) {
        if (!segments_[seg].issued) {
          fail(cycle, name + ": " + where(host, *req) + " never reached memory");
          break;
        }
      }
    }
    for (int group_index = 0; group_index < kGroups; ++group_index) {
      Group& group = state.groups[group_index];
      for (const Flush& flush : group.flushes) {
        if (flush.reported || flush.stale) continue;
        fail(cycle, name + " group " + std::to_string(group_index) + " sequence " + std::to_string(flush.seq) +
                        (flush.sync ? " FLUSH_SYNC never answered" : " FLUSH_REQ never covered by a record"));
        break;
      }
    }
    for (int vector = 0; vector < kVectors; ++vector) {
      const Obligation& obligation = state.obligations[vector];
      if (obligation.count == 0 || !obligation.definite) continue;
      const std::vector<uint32_t> masks = cell_values(state.msix_mask[vector], cycle, cycle, 5, 0);
      if (std::find(masks.begin(), masks.end(), 1u) != masks.end()) continue;
      fail(cycle, name + " vector " + std::to_string(vector) + ": event at cycle " +
                      std::to_string(obligation.first) + " never sent its MSI-X message");
    }
  }
  if (verbose_) {
    std::fprintf(stderr,
                 "model: checked %llu host B, %llu host R beats, %llu memory AW, %llu memory AR, %llu records, "
                 "%llu messages, %llu FLUSH_SYNC, %llu register reads, %llu APB, %llu firmware, %llu writes in "
                 "snapshots, %llu drains, %llu drain logs, %llu drain APB; %llu mismatches\n",
                 (unsigned long long)checked_.host_b, (unsigned long long)checked_.host_r,
                 (unsigned long long)checked_.mem_aw, (unsigned long long)checked_.mem_ar,
                 (unsigned long long)checked_.records, (unsigned long long)checked_.messages,
                 (unsigned long long)checked_.syncs, (unsigned long long)checked_.register_reads,
                 (unsigned long long)checked_.apb, (unsigned long long)checked_.fw,
                 (unsigned long long)checked_.snapshot_writes, (unsigned long long)checked_.drains,
                 (unsigned long long)checked_.drain_logs, (unsigned long long)checked_.drain_apb,
                 (unsigned long long)mismatches_);
  }
  for (const auto& entry : fw_) {
    if (!entry.second.done) {
      fail(cycle, "end of test: firmware " + std::string(entry.second.write ? "write" : "read") + " id " +
                      hex(entry.second.ev.id) + " addr " + hex(entry.second.ev.addr) + " never completed");
      break;
    }
  }
}

}  // namespace model
}  // namespace gdv
