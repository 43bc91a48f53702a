#include <algorithm>

#include "gdv_model.h"
#include "gdv_model_util.h"

namespace gdv {
namespace model {

// register cells

CellEvent ReferenceModel::refine(const CellEvent& event) const {
  CellEvent refined = event;
  if (refined.host < 0) return refined;
  if (refined.peer_visible) {
    const uint64_t retired = earlier_writes_retired(refined.host, refined.stream);
    refined.lo = std::max(refined.lo, retired);
  }
  uint64_t horizon = horizon_after(refined.host, refined.stream, !refined.flush_path);
  if (horizon != kNever) {
    if (refined.flush_path) horizon += kHorizonSlack;
    refined.hi = std::min(refined.hi, horizon);
  }

  // a register queue write lands soon after the ordering point unless a peer-visible write holds the queue
  if (!refined.flush_path) {
    const uint64_t passed = horizon_after(refined.host, refined.stream, false);
    if (passed != kNever) {
      bool held = false;
      for (const auto& write : hosts_[refined.host].peer_writes) {
        if (write.first > refined.stream) break;
        const uint64_t landed = std::max(write.second, earlier_writes_retired(refined.host, write.first));
        if (landed == kNever || landed > passed) held = true;
      }
      if (!held) refined.hi = std::min(refined.hi, passed + kHorizonSlack);
    }
  }
  if (refined.hi < refined.lo) refined.hi = refined.lo;
  return refined;
}

std::vector<uint32_t> ReferenceModel::cell_values(const Cell& cell, uint64_t from, uint64_t to, int reader,
                                                  uint64_t reader_stream) const {
  std::vector<CellEvent> events;
  events.reserve(cell.events.size());
  for (const CellEvent& event : cell.events) events.push_back(refine(event));
  auto own = [&](const CellEvent& event) { return event.host >= 0 && event.host == reader && reader < kHosts; };
  auto forced = [&](const CellEvent& event) { return own(event) && event.stream < reader_stream; };

  std::vector<uint32_t> values;
  for (size_t index = 0; index < events.size(); ++index) {
    const CellEvent& event = events[index];
    if (own(event) && event.stream > reader_stream && !event.flush_path) continue;
    if (!(event.lo <= to || forced(event))) continue;
    bool superseded = false;
    for (size_t later = 0; later < events.size() && !superseded; ++later) {
      if (later == index) continue;
      const CellEvent& other = events[later];
      if (other.optional) continue;
      const bool after = (other.source == event.source && other.source >= 0 && other.order > event.order) ||
                         other.lo > event.hi || (event.source == -1 && later > index);
      const bool before_read = other.hi < from || forced(other);
      superseded = after && before_read;
    }
    if (!superseded && std::find(values.begin(), values.end(), event.value) == values.end()) {
      values.push_back(event.value);
    }
  }
  if (values.empty()) values.push_back(cell.last());
  return values;
}

bool ReferenceModel::cell_allows(const Cell& cell, uint32_t value, uint64_t from, uint64_t to, int reader,
                                 uint64_t reader_stream) const {
  const std::vector<uint32_t> values = cell_values(cell, from, to, reader, reader_stream);
  return std::find(values.begin(), values.end(), value) != values.end();
}

bool ReferenceModel::bits_allow(const std::array<Cell, 32>& cells, uint32_t value, uint64_t from, uint64_t to,
                                int reader, uint64_t reader_stream, int count) const {
  for (int bit = 0; bit < count; ++bit) {
    if (!cell_allows(cells[bit], (value >> bit) & 1, from, to, reader, reader_stream)) return false;
  }
  return true;
}

void ReferenceModel::cell_write(Cell& cell, const Request& request, uint64_t cycle, uint32_t value,
                                bool peer_visible, bool flush_path) {
  if (peer_visible) {
    auto& writes = hosts_[request.host].peer_writes;
    if (writes.empty() || writes.back().first != request.stream) writes.push_back({request.stream, cycle});
  }
  CellEvent event;
  event.lo = cycle;
  event.hi = kNever;
  event.source = request.host;
  event.order = request.stream;
  event.value = value;
  event.host = request.host;
  event.stream = request.stream;
  event.peer_visible = peer_visible;
  event.flush_path = flush_path;
  cell.events.push_back(event);
}

void ReferenceModel::cell_hw(Cell& cell, uint64_t lo, uint64_t hi, uint32_t value) {
  CellEvent event;
  event.lo = lo;
  event.hi = hi;
  event.source = 5;
  event.order = lo;
  event.value = value;
  cell.events.push_back(event);
}

// fault queue

void ReferenceModel::fault_push(int host, const Request& request, uint64_t cycle) {
  if (request.link_down) return;
  HostState& state = hosts_[host];

  // a link fall after the access has already emptied the queue the record went into
  const uint64_t fall = fall_after(host, request.ev.cycle);
  if (fall != kNever) {
    if (cycle < fall) state.fault_cycles.push_back(cycle);
    return;
  }
  state.fault_cycles.push_back(cycle);
  auto owner = requests_.find(request.id);
  if (owner != requests_.end()) owner->second.fault_cycle = cycle;
  const AddrEvent& ev = request.ev;
  std::array<uint32_t, 4> record{};
  record[0] = static_cast<uint32_t>(ev.addr);
  record[1] = static_cast<uint32_t>(ev.addr >> 32);
  record[2] = (ev.id & 0xFF) | uint32_t(ev.len) << 8 | uint32_t(ev.user & 7) << 16 | uint32_t(request.write) << 19 |
              uint32_t(request.look.cause) << 20 | uint32_t(ev.size & 7) << 24 | uint32_t(ev.burst & 3) << 28;
  FaultQueueState& queue = state.fault_queue;
  if (queue.records.size() >= size_t(kFaultDepth)) {
    state.fault_drop_cycles.push_back(cycle);
    cell_hw(state.fault_ovf, cycle, cycle + kLookupCycles, 1);
  } else {
    const bool was_empty = queue.records.empty();
    queue.records.push_back(record);
    if (was_empty) add_obligation(host, kVectorFault, cycle, true);
  }
  queue.cycle = cycle;
  state.fault_history.push_back(queue);
}

void ReferenceModel::fault_pop(int host, uint64_t stream, uint64_t cycle) {
  HostState& state = hosts_[host];
  state.fault_pops.push_back({stream, cycle});
  FaultQueueState& queue = state.fault_queue;
  if (!queue.records.empty()) queue.records.pop_front();
  ++queue.pops;
  queue.cycle = cycle;
  state.fault_history.push_back(queue);
}

bool ReferenceModel::fault_read_ok(int host, const Request& request, uint32_t value, uint64_t from, uint64_t to,
                                   std::string& expected) const {
  const HostState& state = hosts_[host];
  uint64_t required = 0;
  for (const auto& pop : state.fault_pops) required += pop.first < request.stream;
  const uint32_t offset = request.offset;
  auto value_of = [&](const FaultQueueState& queue) -> uint32_t {
    if (offset == 0x514) return static_cast<uint32_t>(queue.records.size());
    const int word = static_cast<int>((offset - 0x500) / 4);
    return queue.records.empty() ? 0 : queue.records.front()[word];
  };
  const auto& history = state.fault_history;
  bool ok = false;
  for (size_t index = 0; index < history.size(); ++index) {
    const FaultQueueState& queue = history[index];
    if (queue.pops != required) continue;
    const uint64_t start = queue.cycle;
    const uint64_t end = index + 1 < history.size() ? history[index + 1].cycle : kNever;
    if (start > to || (end != kNever && end + kLookupCycles < from)) continue;
    const uint32_t predicted = value_of(queue);
    expected = hex(predicted);
    ok |= predicted == value;
  }
  return ok;
}

// host register file

void ReferenceModel::host_register_write(Request& request, uint64_t cycle) {
  const int host = request.host;
  HostState& state = hosts_[host];
  const uint32_t offset = request.offset;
  const uint32_t value = request.wdata;

  if (offset == 0x010) {
    add_flush(request, (value >> 16) & 3, value & 0xFFFF, false, cycle);
    return;
  }
  if (offset >= 0x100 && offset < 0x100 + 0x20 * kGroups) {
    Group& group = state.groups[(offset - 0x100) / 0x20];
    switch (offset & 0x1F) {
      case 0x0:
        cell_write(group.record_lo, request, cycle, value & ~0xFu, false, true);
        break;
      case 0x4:
        cell_write(group.record_hi, request, cycle, value, false, true);
        break;
      case 0x8:
        cell_write(group.coalesce, request, cycle, value & 0xFFFF, false, true);
        break;
      case 0xC:
        if (value & 1) {
          Clear clear;
          clear.stream = request.stream;
          clear.lo = cycle;
          for (const Flush& flush : group.flushes) clear.flush_index += flush.stream < request.stream;
          group.clears.push_back(clear);
        }
        break;
      default:
        break;
    }
    return;
  }
  if (offset == 0x200) {
    if (value & 1) cell_write(state.mem_err, request, cycle, 0, false, false);
    return;
  }
  if (offset == 0x304) {
    for (int bit = 0; bit < 32; ++bit) {
      if ((value >> bit) & 1) cell_write(state.db[bit], request, cycle, 0, false, false);
    }
    return;
  }
  if (offset == 0x30C) {
    for (int bit = 0; bit < 32; ++bit) {
      if ((value >> bit) & 1) cell_write(state.db_mask[bit], request, cycle, 1, false, false);
    }
    return;
  }
  if (offset == 0x310) {
    doorbell_mask_clear(host, value, request, cycle);
    return;
  }
  if (offset >= 0x320 && offset < 0x320 + 4 * kHosts) {
    doorbell_set(static_cast<int>((offset - 0x320) / 4), host, value & 0xFF, request, cycle);
    return;
  }
  if (offset >= 0x400 && offset < 0x400 + 4 * kScratchpads) {
    cell_write(spad_[(offset - 0x400) / 4], request, cycle, value, true, false);
    return;
  }
  if (offset == 0x510) {
    fault_pop(host, request.stream, cycle);
    return;
  }
  if (offset == 0x518) {
    if (value & 1) cell_write(state.fault_ovf, request, cycle, 0, false, false);
    return;
  }
  if (offset >= 0x800 && offset < 0x800 + 0x10 * kVectors) {
    const int vector = static_cast<int>((offset - 0x800) / 0x10);
    switch (offset & 0xF) {
      case 0x0:
        cell_write(state.msix_addr_lo[vector], request, cycle, value & ~3u, false, false);
        break;
      case 0x4:
        cell_write(state.msix_addr_hi[vector], request, cycle, value, false, false);
        break;
      case 0x8:
        cell_write(state.msix_data[vector], request, cycle, value, false, false);
        break;
      default: {
        cell_write(state.msix_mask[vector], request, cycle, value & 1, false, false);
        if ((value & 1) == 0) {
          const std::vector<uint32_t> pending = cell_values(state.pba[vector], cycle, cycle, 5, 0);
          if (std::find(pending.begin(), pending.end(), 1u) != pending.end()) {
            add_obligation(host, vector, cycle, pending.size() == 1);
            cell_hw(state.pba[vector], cycle, kNever, 0);
          }
        }
        break;
      }
    }
  }
}

void ReferenceModel::doorbell_set(int target, int source, uint32_t bits, const Request& request, uint64_t cycle) {
  HostState& state = hosts_[target];
  bool event = false;
  bool definite = true;
  for (int bit = 0; bit < 8; ++bit) {
    if (!((bits >> bit) & 1)) continue;
    const int index = 8 * source + bit;
    const std::vector<uint32_t> was = cell_values(state.db[index], cycle, kNever, 5, 0);
    const std::vector<uint32_t> mask = cell_values(state.db_mask[index], cycle, kNever, 5, 0);
    cell_write(state.db[index], request, cycle, 1, true, false);
    if (std::find(was.begin(), was.end(), 0u) != was.end() && std::find(mask.begin(), mask.end(), 0u) != mask.end()) {
      event = true;
      definite &= was.size() == 1 && mask.size() == 1;
    }
  }
  if (event) add_obligation(target, kVectorDoorbell, cycle, definite && !link_down_at(target, cycle));
}

void ReferenceModel::doorbell_mask_clear(int host, uint32_t bits, const Request& request, uint64_t cycle) {
  HostState& state = hosts_[host];
  bool event = false;
  bool definite = true;
  for (int bit = 0; bit < 32; ++bit) {
    if (!((bits >> bit) & 1)) continue;
    const std::vector<uint32_t> set = cell_values(state.db[bit], cycle, kNever, 5, 0);
    const std::vector<uint32_t> mask = cell_values(state.db_mask[bit], cycle, kNever, 5, 0);
    cell_write(state.db_mask[bit], request, cycle, 0, false, false);
    if (std::find(set.begin(), set.end(), 1u) != set.end() && std::find(mask.begin(), mask.end(), 1u) != mask.end()) {
      event = true;
      definite &= set.size() == 1 && mask.size() == 1;
    }
  }
  if (event) add_obligation(host, kVectorDoorbell, cycle, definite);
}

void ReferenceModel::check_register_read(Request& req, const WideREvent& ev) {
  ++checked_.register_reads;
  const int host = req.host;
  HostState& state = hosts_[host];
  const uint32_t offset = req.offset;
  const int lane = static_cast<int>((req.ev.addr >> 2) & 7);
  const uint32_t value = word_at(ev.data.data() + lane * 4);
  const std::string context = where(host, req) + " register " + hex(offset);
  const uint64_t from = req.ev.cycle;
  const uint64_t to = ev.cycle;
  note_horizon(host, req.stream, ev.cycle, true);

  if (ev.resp != Resp::okay) {
    fail(ev.cycle, context + ": " + resp_name(ev.resp) + ", expected OKAY");
    return;
  }
  for (int other = 0; other < 8; ++other) {
    if (other != lane && word_at(ev.data.data() + other * 4) != 0) {
      fail(ev.cycle, context + ": lane " + std::to_string(other) + " is not zero");
      break;
    }
  }

  bool ok = true;
  std::string expected;
  auto single = [&](uint32_t predicted) {
    expected = hex(predicted);
    ok = value == predicted;
  };
  auto cell = [&](const Cell& source) {
    const std::vector<uint32_t> values = cell_values(source, from, to, host, req.stream);
    ok = std::find(values.begin(), values.end(), value) != values.end();
    for (uint32_t allowed : values) expected += (expected.empty() ? "" : " or ") + hex(allowed);
  };
  auto bits = [&](const std::array<Cell, 32>& source, int count) {
    ok = count == 32 || (value >> count) == 0;
    for (int bit = 0; bit < count && ok; ++bit) {
      const uint32_t seen = (value >> bit) & 1;
      if (!cell_allows(source[bit], seen, from, to, host, req.stream)) {
        ok = false;
        expected = "bit " + std::to_string(bit) + " to be " + std::to_string(seen ^ 1);
      }
    }
    if (expected.empty()) expected = "no bit above " + std::to_string(count - 1);
  };

  if (offset == 0x000) {
    single(kBlockId);
  } else if (offset == 0x004) {
    single(static_cast<uint32_t>(host));
  } else if (offset >= 0x020 && offset < 0x020 + 4 * kGroups) {
    const int group_index = static_cast<int>((offset - 0x020) / 4);
    Group& group = state.groups[group_index];
    Flush* flush = nullptr;
    for (auto candidate = group.flushes.rbegin(); candidate != group.flushes.rend() && !flush; ++candidate) {
      if (candidate->request == req.id) flush = &*candidate;
    }
    ++checked_.syncs;
    if (!flush) {
      fail(ev.cycle, context + ": FLUSH_SYNC answered but the model holds no flush for it");
      return;
    }
    const uint16_t seq = value & 0xFFFF;
    const uint8_t status = (value >> 16) & 0xFF;
    if (seq != flush->seq || (value >> 24) != 0) {
      fail(ev.cycle, context + ": FLUSH_SYNC returned " + hex(value) + ", expected sequence " +
                         std::to_string(flush->seq));
    }
    if (flush->writes_open || flush->ready >= ev.cycle) {
      fail(ev.cycle, context + ": FLUSH_SYNC returned before every write of its epoch had its memory B");
    }
    const std::set<uint8_t> allowed = flush_status(host, group_index, *flush, ev.cycle);
    if (!allowed.count(status)) {
      fail(ev.cycle, context + ": FLUSH_SYNC status " + std::to_string(status) + ", expected " +
                         std::to_string(*allowed.begin()));
    }
    flush_reported(host, group_index, *flush, ev.cycle, status);
    return;
  } else if (offset >= 0x100 && offset < 0x100 + 0x20 * kGroups) {
    const int group_index = static_cast<int>((offset - 0x100) / 0x20);
    Group& group = state.groups[group_index];
    switch (offset & 0x1F) {
      case 0x0:
        cell(group.record_lo);
        break;
      case 0x4:
        cell(group.record_hi);
        break;
      case 0x8:
        cell(group.coalesce);
        break;
      case 0xC: {
        const std::set<uint32_t> values = grp_err_values(host, group_index, from, to);
        ok = values.count(value) != 0;
        for (uint32_t allowed : values) expected += (expected.empty() ? "" : " or ") + hex(allowed);
        break;
      }
      default:
        ok = grp_seq_ok(host, group_index, req, value, from, to, expected);
        break;
    }
  } else if (offset == 0x200) {
    cell(state.mem_err);
  } else if (offset == 0x300) {
    bits(state.db, 32);
  } else if (offset == 0x308) {
    bits(state.db_mask, 32);
  } else if (offset >= 0x400 && offset < 0x400 + 4 * kScratchpads) {
    cell(spad_[(offset - 0x400) / 4]);
  } else if ((offset >= 0x500 && offset < 0x510) || offset == 0x514) {
    ok = fault_read_ok(host, req, value, from, to, expected);
  } else if (offset == 0x518) {
    cell(state.fault_ovf);
  } else if (offset >= 0x800 && offset < 0x800 + 0x10 * kVectors) {
    const int vector = static_cast<int>((offset - 0x800) / 0x10);
    switch (offset & 0xF) {
      case 0x0:
        cell(state.msix_addr_lo[vector]);
        break;
      case 0x4:
        cell(state.msix_addr_hi[vector]);
        break;
      case 0x8:
        cell(state.msix_data[vector]);
        break;
      default:
        cell(state.msix_mask[vector]);
        break;
    }
  } else if (offset == 0x900) {
    std::array<Cell, 32> pba;
    for (int vector = 0; vector < kVectors; ++vector) pba[vector] = state.pba[vector];
    bits(pba, kVectors);
  } else {
    single(0);
  }
  if (!ok) fail(ev.cycle, context + ": read " + hex(value) + ", expected " + expected);
}

// management file

namespace {

enum class Apb {
  unmapped,
  id,
  link,
  drr,
  out_miss,
  out_miss_lo,
  out_miss_hi,
  spad,
  win_field,
  win_en,
  win_set,
  win_clr,
  win_busy,
  fault_cnt,
  fault_drop,
  mem_err_cnt,
  out_field,
  out_en,
  out_set,
  out_clr,
  out_fault
};

struct ApbReg {
  Apb type = Apb::unmapped;
  int host = 0;
  int index = 0;
  uint32_t field = 0;
};

ApbReg decode(uint16_t addr) {
  ApbReg reg;
  if (addr & 3) return reg;
  if (addr == 0x0000) reg.type = Apb::id;
  if (addr == 0x0004) reg.type = Apb::link;
  if (addr >= 0x0010 && addr < 0x0010 + 4 * kHosts) {
    reg.type = Apb::drr;
    reg.host = (addr - 0x0010) / 4;
  }
  if (addr == 0x0020) reg.type = Apb::out_miss;
  if (addr == 0x0024) reg.type = Apb::out_miss_lo;
  if (addr == 0x0028) reg.type = Apb::out_miss_hi;
  if (addr >= 0x0100 && addr < 0x0100 + 4 * kScratchpads) {
    reg.type = Apb::spad;
    reg.index = (addr - 0x0100) / 4;
  }
  if (addr >= 0x1000 && addr < 0x1000 + 0x400 * kHosts) {
    reg.host = (addr - 0x1000) / 0x400;
    const uint32_t offset = (addr - 0x1000) % 0x400;
    if (offset < 0x200) {
      reg.index = offset / 0x20;
      reg.field = offset % 0x20;
      if (reg.field <= 0x14) reg.type = Apb::win_field;
    } else if (offset == 0x200) {
      reg.type = Apb::win_en;
    } else if (offset == 0x204) {
      reg.type = Apb::win_set;
    } else if (offset == 0x208) {
      reg.type = Apb::win_clr;
    } else if (offset == 0x20C) {
      reg.type = Apb::win_busy;
    } else if (offset == 0x210) {
      reg.type = Apb::fault_cnt;
    } else if (offset == 0x214) {
      reg.type = Apb::fault_drop;
    } else if (offset == 0x218) {
      reg.type = Apb::mem_err_cnt;
    }
  }
  if (addr >= 0x2000 && addr < 0x2000 + 0x20 * kHosts * kOutWindows) {
    const uint32_t number = (addr - 0x2000) / 0x20;
    reg.host = number / kOutWindows;
    reg.index = number % kOutWindows;
    reg.field = (addr - 0x2000) % 0x20;
    if (reg.field <= 0x10) reg.type = Apb::out_field;
  }
  if (addr >= 0x2400 && addr < 0x2400 + 0x10 * kHosts) {
    reg.host = (addr - 0x2400) / 0x10;
    const uint32_t offset = (addr - 0x2400) % 0x10;
    reg.type = offset == 0 ? Apb::out_en : offset == 4 ? Apb::out_set : offset == 8 ? Apb::out_clr : Apb::out_fault;
  }
  return reg;
}

uint32_t count_between(const std::vector<uint64_t>& cycles, uint64_t limit) {
  uint32_t count = 0;
  for (uint64_t cycle : cycles) count += cycle <= limit;
  return count;
}

}  // namespace

void ReferenceModel::prune_busy(int host, int window) {
  std::vector<uint64_t>& busy = hosts_[host].busy[window];
  std::vector<uint64_t> keep;
  for (uint64_t id : busy) {
    auto found = segments_.find(id);
    if (found == segments_.end()) continue;
    const Segment& segment = found->second;
    const uint64_t finish = segment.write ? segment.b_cycle : segment.done_cycle;
    if (finish != kNever && finish + kSettleCycles < now_) continue;
    keep.push_back(id);
  }
  busy.swap(keep);
}

bool ReferenceModel::window_busy_possible(int host, int window, uint64_t cycle, bool& definite) const {
  definite = false;
  bool possible = false;
  for (uint64_t id : hosts_[host].busy[window]) {
    auto found = segments_.find(id);
    if (found == segments_.end()) continue;
    const Segment& segment = found->second;
    uint64_t finish = segment.write ? segment.b_cycle : segment.done_cycle;
    const bool open_ended = segment.dropped || fall_after(host, segment.lookup_cycle) != kNever;
    if (segment.lookup_cycle > cycle) continue;
    if (finish == kNever || finish + kSettleCycles >= cycle) possible = true;
    // a read may leave WIN_BUSY once its data is on the way to the host port, before the host takes the beat
    const bool data_pending = segment.write || segment.rows_read < segment.rows;

    // the count rises only when the lookup ends, which a full stream can delay, so it needs proof of that
    const Request* owner = nullptr;
    auto request_found = requests_.find(segment.request);
    if (request_found != requests_.end()) owner = &request_found->second;
    const bool looked_up = std::min(segment.aw_cycle, segment.ar_cycle) < cycle ||
                           horizon_after(host, segment.stream, false) < cycle ||
                           (owner && owner->b_done && owner->b_resp == Resp::okay);
    if (finish == kNever && data_pending && !open_ended && looked_up) definite = true;
  }
  for (uint64_t id : pending_lookup_) {
    auto found = requests_.find(id);
    if (found == requests_.end() || found->second.resolved || found->second.host != host) continue;
    possible = true;
  }
  return possible;
}

void ReferenceModel::on_apb(const ApbEvent& ev) {
  advance(ev.cycle);
  ++checked_.apb;
  if (ev.cycle <= reset_release_) fail(ev.cycle, "APB access completed while the block is in reset");
  const ApbReg reg = decode(ev.addr);
  if (reg.type == Apb::win_field || reg.type == Apb::win_busy) {
    for (int window = 0; window < kWindows; ++window) prune_busy(reg.host, window);
  }
  const std::string context = std::string("APB ") + (ev.write ? "write " : "read ") + hex(ev.addr) +
                              (ev.write ? " data " + hex(ev.wdata) : std::string());
  if (reg.type == Apb::unmapped) {
    if (!ev.slverr) fail(ev.cycle, context + ": no PSLVERR for an unmapped address");
    return;
  }
  if (ev.write) {
    if (ev.strb != 0xF) {
      if (!ev.slverr) fail(ev.cycle, context + ": no PSLVERR for strobes " + hex(ev.strb));
      return;
    }
    apb_write(ev);
  } else {
    if (ev.slverr) fail(ev.cycle, context + ": PSLVERR on a read of a mapped register");
    apb_read(ev);
  }
}

void ReferenceModel::apb_write(const ApbEvent& ev) {
  const ApbReg reg = decode(ev.addr);
  const uint32_t value = ev.wdata;
  const std::string context = "APB write " + hex(ev.addr) + " data " + hex(value);
  auto expect_error = [&](bool error, const char* why) {
    if (error != ev.slverr) fail(ev.cycle, context + (error ? ": no PSLVERR, expected for " : ": PSLVERR, but ") + why);
  };
  HostState& state = hosts_[reg.host];
  WinTable table = state.windows.back().second;
  bool table_changed = false;

  switch (reg.type) {
    case Apb::drr:
      expect_error(false, "the register is writable");
      drr_weight_[reg.host] = value & 0xF;
      break;
    case Apb::out_miss:
      expect_error(false, "the register is writable");
      if (value & 1) out_miss_ = false;
      break;
    case Apb::spad: {
      expect_error(false, "the register is writable");
      CellEvent event;
      event.lo = ev.cycle;
      event.hi = ev.cycle;
      event.source = 4;
      event.order = ev.cycle;
      event.value = value;
      spad_[reg.index].events.push_back(event);
      break;
    }
    case Apb::win_field: {
      WinCfg& window = table[reg.index];
      bool busy_definite = false;
      const bool busy = window_busy_possible(reg.host, reg.index, ev.cycle, busy_definite);
      const bool range_error = reg.field == 0x08 && ((value & 0x3F) < 12 || (value & 0x3F) > 52);
      const bool must = window.en || busy_definite || range_error;
      if (must || !busy) {
        expect_error(must, window.en ? "the window is enabled" : busy_definite ? "the window is busy"
                                                                               : "WIN_SIZE out of range");
      }
      if (ev.slverr) break;
      switch (reg.field) {
        case 0x00:
          window.base = (window.base & ~uint64_t{0xFFFFFFFF}) | (value & 0xFFFFF000u);
          break;
        case 0x04:
          window.base = (window.base & 0xFFFFFFFFu) | (uint64_t(value) << 32);
          break;
        case 0x08:
          window.size = value & 0x3F;
          break;
        case 0x0C:
          window.xlat = (window.xlat & ~uint64_t{0xFFFFFFFF}) | (value & 0xFFFFF000u);
          break;
        case 0x10:
          window.xlat = (window.xlat & 0xFFFFFFFFu) | (uint64_t(value & 0xFFFFF) << 32);
          break;
        case 0x14:
          window.attr = value & 0x737;
          break;
        default:
          break;
      }
      table_changed = true;
      break;
    }
    case Apb::win_set:
    case Apb::win_clr:
      expect_error(false, "the register is writable");
      for (int index = 0; index < kWindows; ++index) {
        if ((value >> index) & 1) table[index].en = reg.type == Apb::win_set;
      }
      table_changed = true;
      break;
    case Apb::out_field: {
      OutWinCfg& window = out_windows_[reg.host][reg.index];
      const bool range_error = reg.field == 0x08 && ((value & 0x3F) < 12 || (value & 0x3F) > 48);
      bool recent = false;
      for (const auto& disable : out_disable_[reg.host]) {
        if (((disable.second >> reg.index) & 1) && disable.first + kSettleCycles >= ev.cycle) recent = true;
      }
      if (!recent) {
        expect_error(window.en || range_error, window.en ? "the outbound window is enabled" : "OUT_SIZE out of range");
      }
      if (ev.slverr) break;
      switch (reg.field) {
        case 0x00:
          window.base = (window.base & ~uint64_t{0xFFFFFFFF}) | (value & 0xFFFFF000u);
          break;
        case 0x04:
          window.base = (window.base & 0xFFFFFFFFu) | (uint64_t(value & 0xFFFF) << 32);
          break;
        case 0x08:
          window.size = value & 0x3F;
          break;
        case 0x0C:
          window.xlat = (window.xlat & ~uint64_t{0xFFFFFFFF}) | (value & 0xFFFFF000u);
          break;
        default:
          window.xlat = (window.xlat & 0xFFFFFFFFu) | (uint64_t(value) << 32);
          break;
      }
      break;
    }
    case Apb::out_set:
    case Apb::out_clr:
      expect_error(false, "the register is writable");
      for (int index = 0; index < kOutWindows; ++index) {
        if (((value >> index) & 1) == 0) continue;

        // a host error on the window in the same cycle wins over the enable
        bool faulted = false;
        for (const auto& disable : out_disable_[reg.host]) {
          if (((disable.second >> index) & 1) && disable.first == ev.cycle) faulted = true;
        }
        out_windows_[reg.host][index].en = reg.type == Apb::out_set && !faulted;
      }
      break;
    case Apb::out_fault:
      expect_error(false, "the register is writable");
      out_fault_[reg.host] &= static_cast<uint8_t>(~value);
      break;
    default:
      expect_error(false, "writes to read-only registers are ignored");
      break;
  }
  if (table_changed) state.windows.push_back({ev.cycle, table});
}

void ReferenceModel::apb_read(const ApbEvent& ev) {
  const ApbReg reg = decode(ev.addr);
  const std::string context = "APB read " + hex(ev.addr);
  HostState& state = hosts_[reg.host];
  const WinTable& table = state.windows.back().second;
  const uint32_t value = ev.rdata;
  auto exact = [&](uint32_t predicted) {
    if (value != predicted) fail(ev.cycle, context + ": read " + hex(value) + ", expected " + hex(predicted));
  };
  auto range = [&](uint32_t low, uint32_t high) {
    if (value < low || value > high) {
      fail(ev.cycle, context + ": read " + std::to_string(value) + ", expected " + std::to_string(low) + " to " +
                         std::to_string(high));
    }
  };

  switch (reg.type) {
    case Apb::id:
      exact(kBlockId);
      break;
    case Apb::link: {
      uint32_t now = 0;
      uint32_t before = 0;
      for (int host = 0; host < kHosts; ++host) {
        now |= uint32_t(!link_down_at(host, ev.cycle)) << host;
        before |= uint32_t(!link_down_at(host, ev.cycle > 2 ? ev.cycle - 2 : 0)) << host;
      }
      if (value != now && value != before) exact(now);
      break;
    }
    case Apb::drr:
      exact(drr_weight_[reg.host]);
      break;
    case Apb::out_miss:
      exact(out_miss_ ? 1 : 0);
      break;
    case Apb::out_miss_lo:
      exact(static_cast<uint32_t>(out_miss_addr_));
      break;
    case Apb::out_miss_hi:
      exact(static_cast<uint32_t>(out_miss_addr_ >> 32) & 0xFFFF);
      break;
    case Apb::spad:
      if (!cell_allows(spad_[reg.index], value, ev.cycle, ev.cycle, 4, 0)) {
        const std::vector<uint32_t> values = cell_values(spad_[reg.index], ev.cycle, ev.cycle, 4, 0);
        std::string allowed;
        for (uint32_t entry : values) allowed += " " + hex(entry);
        fail(ev.cycle, context + ": read " + hex(value) + ", allowed" + allowed);
      }
      break;
    case Apb::win_field: {
      const WinCfg& window = table[reg.index];
      switch (reg.field) {
        case 0x00:
          exact(static_cast<uint32_t>(window.base) & 0xFFFFF000u);
          break;
        case 0x04:
          exact(static_cast<uint32_t>(window.base >> 32));
          break;
        case 0x08:
          exact(window.size);
          break;
        case 0x0C:
          exact(static_cast<uint32_t>(window.xlat) & 0xFFFFF000u);
          break;
        case 0x10:
          exact(static_cast<uint32_t>(window.xlat >> 32) & 0xFFFFF);
          break;
        case 0x14:
          exact(window.attr);
          break;
        default:
          exact(0);
          break;
      }
      break;
    }
    case Apb::win_en: {
      uint32_t enables = 0;
      for (int index = 0; index < kWindows; ++index) enables |= uint32_t(table[index].en) << index;
      exact(enables);
      break;
    }
    case Apb::win_busy: {
      for (int index = 0; index < kWindows; ++index) {
        bool definite = false;
        const bool possible = window_busy_possible(reg.host, index, ev.cycle, definite);
        const bool bit = (value >> index) & 1;
        if ((bit && !possible) || (!bit && definite)) {
          fail(ev.cycle, context + ": WIN_BUSY bit " + std::to_string(index) + " is " + std::to_string(bit) +
                             (bit ? " with nothing in flight" : " with a request in flight"));
        }
      }
      if (value >> kWindows) fail(ev.cycle, context + ": WIN_BUSY bits above 15 set");
      break;
    }
    case Apb::fault_cnt:
      range(count_between(state.fault_cycles, ev.cycle > kSettleCycles ? ev.cycle - kSettleCycles : 0),
            count_between(state.fault_cycles, ev.cycle + kLookupCycles) +
                count_between(state.fault_maybe_cycles, ev.cycle + kLookupCycles));
      break;
    case Apb::fault_drop:
      range(count_between(state.fault_drop_cycles, ev.cycle > kSettleCycles ? ev.cycle - kSettleCycles : 0),
            count_between(state.fault_drop_cycles, ev.cycle + kLookupCycles));
      break;
    case Apb::mem_err_cnt:
      range(count_between(state.mem_err_cycles, ev.cycle > kSettleCycles ? ev.cycle - kSettleCycles : 0),
            count_between(state.mem_err_cycles, ev.cycle));
      break;
    case Apb::out_field: {
      const OutWinCfg& window = out_windows_[reg.host][reg.index];
      switch (reg.field) {
        case 0x00:
          exact(static_cast<uint32_t>(window.base) & 0xFFFFF000u);
          break;
        case 0x04:
          exact(static_cast<uint32_t>(window.base >> 32) & 0xFFFF);
          break;
        case 0x08:
          exact(window.size);
          break;
        case 0x0C:
          exact(static_cast<uint32_t>(window.xlat) & 0xFFFFF000u);
          break;
        case 0x10:
          exact(static_cast<uint32_t>(window.xlat >> 32));
          break;
        default:
          exact(0);
          break;
      }
      break;
    }
    case Apb::out_en: {
      uint32_t enables = 0;
      uint32_t maybe = 0;
      for (int index = 0; index < kOutWindows; ++index) {
        enables |= uint32_t(out_windows_[reg.host][index].en) << index;
      }
      for (const auto& disable : out_disable_[reg.host]) {
        if (disable.first + kSettleCycles >= ev.cycle) maybe |= disable.second;
      }
      if ((value & ~maybe) != (enables & ~maybe)) exact(enables);
      break;
    }
    case Apb::out_fault: {
      uint32_t maybe = 0;
      for (const auto& disable : out_disable_[reg.host]) {
        if (disable.first + kSettleCycles >= ev.cycle) maybe |= disable.second;
      }
      if ((value & ~maybe) != (out_fault_[reg.host] & ~maybe)) exact(out_fault_[reg.host]);
      break;
    }
    default:
      exact(0);
      break;
  }
}

}  // namespace model
}  // namespace gdv
