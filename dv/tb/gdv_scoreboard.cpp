#include "gdv_scoreboard.h"

#include <algorithm>
#include <cstdio>

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string host_name(int host) { return "host " + std::to_string(host); }

// a sequence number, with the flush count once the group has wrapped
std::string sequence_name(uint64_t number) {
  std::string name = std::to_string(number & 0xFFFF);
  if (number > 0xFFFF) name += " (flush " + std::to_string(number) + ")";
  return name;
}

int64_t writer_key(int host, int64_t index) { return (int64_t{host} << 40) | index; }

uint32_t lane_word(const std::vector<uint8_t>& data, uint32_t offset) {
  const uint32_t lane = (offset >> 2) & 7;
  uint32_t value = 0;
  for (int byte = 0; byte < 4; ++byte) value |= uint32_t{data[lane * 4 + byte]} << (8 * byte);
  return value;
}

bool register_defined(uint32_t offset) {
  if (offset == reg::kId || offset == reg::kHostInfo || offset == reg::kFlushReq) return true;
  if (offset >= reg::kFlushSync && offset < reg::kFlushSync + 4 * kGroups) return true;
  if (offset >= reg::kGroupBase && offset < reg::kGroupBase + reg::kGroupStride * kGroups) {
    return ((offset - reg::kGroupBase) % reg::kGroupStride) <= reg::kGroupSeq;
  }
  if (offset == reg::kMemErr) return true;
  if (offset >= 0x300 && offset <= 0x310) return true;
  if (offset >= 0x320 && offset < 0x320 + 4 * kHosts) return true;
  if (offset >= reg::kScratchpad && offset < reg::kScratchpad + 4 * 16) return true;
  if (offset >= reg::kFaultHead && offset <= reg::kFaultOverflow) return true;
  if (offset >= reg::kMsixTable && offset < reg::kMsixTable + reg::kMsixStride * kVectors) return true;
  return offset == reg::kMsixPba;
}

}  // namespace

void Scoreboard::reset() {
  windows_ = {};
  groups_ = {};
  for (HostState& host : hosts_) host = HostState{};
  for (auto& queue : faults_) queue.clear();
  link_down_ = {};
  for (auto& expected : outbound_) expected.clear();
  messages_ = {};
  shadow_.clear();
  segment_by_serial_.clear();
  quiesce_ = Quiesce{};
  quiesce_checked_ = {};
  link_fell_ = {};
}

Lookup Scoreboard::lookup(int host, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst, uint8_t bar,
                          bool write) const {
  Lookup result;
  const uint64_t last_beat = (addr & ~uint64_t{31}) + 32ull * len;
  const bool burst_ok = burst == 1 && size == 5 && (len + 1) * 32 <= 256 && (addr >> 12) == (last_beat >> 12);
  if (bar == 0) {
    const uint32_t offset = addr & 0xFFF;
    if (len != 0 || size != 5 || burst != 1 || (offset & 3) || !register_defined(offset)) result.fault = Fault::reg;
    return result;
  }
  if (!burst_ok) {
    result.fault = Fault::burst;
    return result;
  }
  for (int index = 0; index < kWindows; ++index) {
    const Window& entry = windows_[host][index];
    if (!entry.enabled || entry.bar != bar) continue;
    const uint64_t mask = (uint64_t{1} << entry.size_log2) - 1;
    if ((addr & ~mask) != (entry.base & ~mask)) continue;
    result.window = index;
    if (write ? !entry.write : !entry.read) {
      result.fault = Fault::perm;
      return result;
    }
    result.mem_addr = ((entry.xlat & ~mask) | (addr & mask)) & ((uint64_t{1} << 52) - 1);
    result.persistent = entry.persistent;
    result.group = entry.group;
    return result;
  }
  result.fault = Fault::miss;
  return result;
}

void Scoreboard::apb_done(const ApbOp& op) {
  if (!op.write || op.slverr) return;
  if (op.addr < reg::kApbHostBase || op.addr >= reg::kApbHostBase + kHosts * reg::kApbHostStride) return;
  const int host = (op.addr - reg::kApbHostBase) / reg::kApbHostStride;
  const uint16_t offset = (op.addr - reg::kApbHostBase) % reg::kApbHostStride;
  if (offset == reg::kApbWinSetEn || offset == reg::kApbWinClrEn) {
    for (int index = 0; index < kWindows; ++index) {
      if ((op.wdata >> index) & 1) windows_[host][index].enabled = offset == reg::kApbWinSetEn;
    }
    if (offset == reg::kApbWinClrEn) {
      for (const OpPtr& pending : hosts_[host].in_flight) {
        if (pending->window >= 0 && ((op.wdata >> pending->window) & 1)) pending->may_miss = true;
      }
    }
    return;
  }
  if (offset >= kWindows * reg::kApbWinStride) return;
  Window& entry = windows_[host][offset / reg::kApbWinStride];
  switch (offset % reg::kApbWinStride) {
    case reg::kApbWinBaseLo:
      entry.base = (entry.base & ~uint64_t{0xFFFFFFFF}) | (op.wdata & 0xFFFFF000u);
      break;
    case reg::kApbWinBaseHi:
      entry.base = (entry.base & 0xFFFFFFFFull) | (uint64_t{op.wdata} << 32);
      break;
    case reg::kApbWinSize:
      entry.size_log2 = std::min(52, std::max(12, static_cast<int>(op.wdata & 0x3F)));
      break;
    case reg::kApbWinXlatLo:
      entry.xlat = (entry.xlat & ~uint64_t{0xFFFFFFFF}) | (op.wdata & 0xFFFFF000u);
      break;
    case reg::kApbWinXlatHi:
      entry.xlat = (entry.xlat & 0xFFFFFFFFull) | (uint64_t{op.wdata & 0xFFFFF} << 32);
      break;
    case reg::kApbWinAttr:
      entry.read = op.wdata & 1;
      entry.write = (op.wdata >> 1) & 1;
      entry.persistent = (op.wdata >> 2) & 1;
      entry.group = (op.wdata >> 4) & 3;
      entry.bar = (op.wdata >> 8) & 7;
      break;
    default:
      break;
  }
}

void Scoreboard::host_accept(int host, const OpPtr& op) {
  HostState& state = hosts_[host];
  check_drain_point(host, *op);
  // link down: refused without a fault record
  if (link_down_[host]) {
    op->record = -4;
    return;
  }

  Lookup hit = lookup(host, op->addr, op->len, op->size, op->burst, op->user, op->write);
  if (op->user == 0 && op->write && hit.fault == Fault::none) {
    const uint32_t lane = (op->addr >> 2) & 7;
    if (((op->strb[0] >> (4 * lane)) & 0xF) != 0xF) hit.fault = Fault::reg;
  }

  // faults
  if (hit.fault != Fault::none) {
    op->record = -2;
    push_fault(host, *op, hit.fault);
    return;
  }

  // registers
  if (op->user == 0) {
    const uint32_t offset = op->addr & 0xFFF;
    if (op->write) {
      const uint32_t value = lane_word(op->data, offset);
      register_write(host, offset, value, op->order);
      const uint32_t group_offset = offset - reg::kGroupBase;
      if (offset >= reg::kGroupBase && group_offset < kGroups * reg::kGroupStride &&
          group_offset % reg::kGroupStride == reg::kGroupErr && (value & 1))
        groups_[host][group_offset / reg::kGroupStride].clears.push_back(op);
    } else {
      register_read(host, op);
    }
    return;
  }

  op->window = hit.window;
  state.in_flight.push_back(op);

  // memory write: split at 256-byte blocks of the memory address
  if (op->write) {
    const int64_t index = static_cast<int64_t>(state.writes.size());
    op->record = index;
    HostWrite entry;
    entry.op = op;
    entry.order = op->order;
    entry.group = hit.group;
    entry.persistent = hit.persistent;
    const uint64_t first_beat = hit.mem_addr & ~uint64_t{31};
    std::vector<Segment> segments;
    for (int beat = 0; beat <= op->len; ++beat) {
      const uint64_t beat_addr = first_beat + 32ull * beat;
      if (segments.empty() || (segments.back().addr >> 8) != (beat_addr >> 8)) {
        Segment segment;
        segment.addr = beat_addr & ~uint64_t{63};
        segment.write = index;
        segments.push_back(segment);
      }
      Segment& segment = segments.back();
      segment.len = static_cast<uint8_t>(((beat_addr & ~uint64_t{63}) - segment.addr) / 64);
      for (int lane = 0; lane < 32; ++lane) {
        if (!((op->strb[beat] >> lane) & 1)) continue;
        const uint64_t byte_addr = beat_addr + lane;
        segment.bytes.emplace_back(byte_addr, op->data[beat * 32 + lane]);
        if (check_data) {
          auto found = shadow_.find(byte_addr);
          entry.previous.push_back({byte_addr, found == shadow_.end() ? std::make_pair(uint8_t{0}, int64_t{-1})
                                                                       : found->second});
          shadow_[byte_addr] = {op->data[beat * 32 + lane], writer_key(host, index)};
        }
      }
    }
    entry.segments = static_cast<int>(segments.size());
    state.writes.push_back(entry);
    for (Segment& segment : segments) state.expected.push_back(std::move(segment));
    if (hit.persistent) groups_[host][hit.group].writes.push_back(index);
    return;
  }

  // memory read: expected data as of acceptance
  op->record = -3;
  ExpectedRead expected;
  const uint64_t first_beat = hit.mem_addr & ~uint64_t{31};
  for (int beat = 0; beat <= op->len; ++beat) {
    const uint64_t beat_addr = first_beat + 32ull * beat;
    if (state.reads.empty() || (state.reads.back().first >> 8) != (beat_addr >> 8) || beat == 0) {
      state.reads.push_back({beat_addr & ~uint64_t{63}, beat_addr | 63, op.get()});
    } else {
      state.reads.back().last = beat_addr | 63;
    }
    for (int lane = 0; lane < 32; ++lane) {
      const uint64_t byte_addr = beat_addr + lane;
      auto found = shadow_.find(byte_addr);
      if (found == shadow_.end()) {
        expected.value.push_back(fabric_initial_byte(byte_addr));
        expected.writer.push_back(-1);
      } else {
        expected.value.push_back(found->second.first);
        expected.writer.push_back(found->second.second);
      }
    }
  }
  if (check_data) state.pending_reads[op.get()] = std::move(expected);
}

void Scoreboard::push_fault(int host, const AxiOp& op, Fault cause) {
  FaultRecord record;
  record.addr = op.addr;
  record.id = op.id;
  record.len = op.len;
  record.bar = op.user;
  record.write = op.write;
  record.cause = cause;
  record.size = op.size;
  record.burst = op.burst;
  if (faults_[host].size() < 16) faults_[host].push_back(record);
}

// a request whose lookup ended after WIN_CLR_EN: refused as a miss, so it leaves every expectation
void Scoreboard::late_miss(int host, const OpPtr& op) {
  HostState& state = hosts_[host];
  if (op->late_miss) return;
  op->late_miss = true;
  push_fault(host, *op, Fault::miss);
  if (!op->write) {
    state.pending_reads.erase(op.get());
    for (auto segment = state.reads.begin(); segment != state.reads.end();) {
      if (segment->op == op.get()) {
        segment = state.reads.erase(segment);
      } else {
        ++segment;
      }
    }
    return;
  }
  HostWrite& write = state.writes[op->record];
  write.missed = true;
  write.segments_b = write.segments;
  const int64_t key = writer_key(host, op->record);
  for (auto byte = write.previous.rbegin(); byte != write.previous.rend(); ++byte) {
    auto found = shadow_.find(byte->first);
    if (found == shadow_.end() || found->second.second != key) continue;
    if (byte->second.second < 0) {
      shadow_.erase(found);
    } else {
      found->second = byte->second;
    }
  }
  write.previous.clear();
  std::deque<Segment> kept;
  for (Segment& segment : state.expected) {
    if (segment.write != op->record) kept.push_back(std::move(segment));
  }
  state.expected = std::move(kept);
}

Scoreboard::Flush& Scoreboard::add_flush(int host, int group, bool sync, uint64_t order) {
  GroupState& state = groups_[host][group];
  Flush flush;
  flush.number = ++state.issued;
  flush.seq = static_cast<uint16_t>(flush.number);
  flush.sync = sync;
  flush.order = order;
  flush.last_write = static_cast<int64_t>(state.writes.size());
  if (!sync) state.last_request = flush.number;
  state.flushes.push_back(flush);
  return state.flushes.back();
}

void Scoreboard::register_write(int host, uint32_t offset, uint32_t value, uint64_t order) {
  if (offset == reg::kFlushReq) {
    add_flush(host, (value >> 16) & 3, false, order).tag = value & 0xFFFF;
    return;
  }
  if (offset >= reg::kGroupBase && offset < reg::kGroupBase + kGroups * reg::kGroupStride) {
    GroupState& state = groups_[host][(offset - reg::kGroupBase) / reg::kGroupStride];
    switch ((offset - reg::kGroupBase) % reg::kGroupStride) {
      case reg::kRecordLo:
        state.record_addr = (state.record_addr & ~uint64_t{0xFFFFFFFF}) | (value & ~0xFu);
        break;
      case reg::kRecordHi:
        state.record_addr = (state.record_addr & 0xFFFFFFFFull) | (uint64_t{value} << 32);
        break;
      case reg::kCoalesce:
        state.coalesce = value & 0xFFFF;
        break;
      case reg::kGroupErr:
        if (value & 1) state.clear_seen = true;
        break;
      default:
        break;
    }
    return;
  }
  if (offset >= reg::kMsixTable && offset < reg::kMsixTable + kVectors * reg::kMsixStride) {
    MsixEntry& entry = hosts_[host].msix[(offset - reg::kMsixTable) / reg::kMsixStride];
    switch (offset % reg::kMsixStride) {
      case 0x0:
        entry.addr = (entry.addr & ~uint64_t{0xFFFFFFFF}) | (value & ~3u);
        break;
      case 0x4:
        entry.addr = (entry.addr & 0xFFFFFFFFull) | (uint64_t{value} << 32);
        break;
      case 0x8:
        entry.data = value;
        break;
      default:
        entry.masked = value & 1;
        break;
    }
    return;
  }
  if (offset == reg::kFaultPop && !faults_[host].empty()) faults_[host].pop_front();
}

void Scoreboard::register_read(int host, const OpPtr& op) {
  const uint32_t offset = op->addr & 0xFFF;
  if (offset >= reg::kFlushSync && offset < reg::kFlushSync + 4 * kGroups)
    add_flush(host, (offset - reg::kFlushSync) / 4, true, op->order);
}

void Scoreboard::check_flush_success(int host, int group, const Flush& flush, const char* how, uint64_t cycle) {
  GroupState& state = groups_[host][group];
  const int64_t previous_covered = flush.number > 1 ? state.flushes[flush.number - 2].last_write : 0;
  for (int64_t position = static_cast<int64_t>(state.proven_writes); position < flush.last_write; ++position) {
    const HostWrite& write = hosts_[host].writes[state.writes[position]];
    if (write.missed || (write.op->may_miss && write.segments_written == 0)) continue;
    if (write.segments_b != write.segments) {
      fail(host_name(host) + " group " + std::to_string(group) + ": " + how + " success for sequence " +
           sequence_name(flush.number) + " at cycle " + std::to_string(cycle) + " while its persistent write #" +
           std::to_string(state.writes[position]) + " has no memory B yet");
      return;
    }
    // an error whose memory B came after the host B of the last clear ahead of the flush also came after that
    // clear's W beat, so the clear keeps it
    bool kept = false;
    if (write.error_b_cycle != 0) {
      for (auto clear = state.clears.rbegin(); clear != state.clears.rend(); ++clear) {
        if ((*clear)->order > flush.order) continue;
        kept = (*clear)->done && write.error_b_cycle >= (*clear)->done_cycle;
        break;
      }
    }
    if (write.error && (!state.clear_seen || position >= previous_covered || kept)) {
      fail(host_name(host) + " group " + std::to_string(group) + ": " + how + " success for sequence " +
           sequence_name(flush.number) + " although its persistent write #" + std::to_string(state.writes[position]) +
           " got a memory error");
      return;
    }
  }
  state.proven_writes = std::max<size_t>(state.proven_writes, flush.last_write);
}

// Highest flush count n such that flushes 1 to n can all have completed, that is every persistent write of their
// epochs has its memory B or will never reach memory. open_write is the first write that holds flush n + 1.
uint64_t Scoreboard::last_complete_flush(int host, int group, int64_t& open_write) {
  GroupState& state = groups_[host][group];
  const std::vector<HostWrite>& writes = hosts_[host].writes;
  while (state.settled_writes < state.writes.size()) {
    const HostWrite& write = writes[state.writes[state.settled_writes]];
    if (write.segments_b != write.segments) break;
    ++state.settled_writes;
  }

  size_t position = state.settled_writes;
  uint64_t number = state.last_record;
  open_write = -1;
  while (number < state.issued) {
    const size_t epoch_end = static_cast<size_t>(state.flushes[number].last_write);
    // a write that may end in a late miss has no B to wait for until its lookup is known
    for (; position < epoch_end; ++position) {
      const HostWrite& write = writes[state.writes[position]];
      if (write.segments_b != write.segments && !(write.op->may_miss && write.segments_written == 0)) break;
    }
    if (position < epoch_end) {
      open_write = state.writes[position];
      break;
    }
    ++number;
  }
  return number;
}

void Scoreboard::host_done(int host, const OpPtr& op) {
  HostState& state = hosts_[host];
  state.in_flight.erase(std::remove(state.in_flight.begin(), state.in_flight.end(), op), state.in_flight.end());

  // lookup ended after WIN_CLR_EN
  if (op->may_miss && !op->link_cut && op->record != -2) {
    if (op->write && op->record >= 0 && op->bresp == Resp::slverr &&
        state.writes[op->record].segments_written == 0) {
      late_miss(host, op);
    } else if (!op->write && !op->rresp.empty() &&
               std::all_of(op->rresp.begin(), op->rresp.end(), [](Resp resp) { return resp == Resp::slverr; })) {
      late_miss(host, op);
    }
  }
  if (op->late_miss) {
    if (op->write ? op->bresp != Resp::slverr
                  : !std::all_of(op->rresp.begin(), op->rresp.end(), [](Resp resp) { return resp == Resp::slverr; }))
      fail(host_name(host) + ": " + (op->write ? "write to " : "read of ") + hex(op->addr) +
           " passed by a later write at memory did not get SLVERR");
    for (uint8_t byte : op->rdata) {
      if (byte) {
        fail(host_name(host) + ": read of " + hex(op->addr) + " refused after WIN_CLR_EN returned nonzero data");
        break;
      }
    }
    return;
  }

  // refused during link down
  if (op->record == -4) {
    const bool all_error =
        op->write ? op->bresp == Resp::slverr
                  : std::all_of(op->rresp.begin(), op->rresp.end(), [](Resp resp) { return resp == Resp::slverr; });
    if (!all_error)
      fail(host_name(host) + ": " + (op->write ? "write to " : "read of ") + hex(op->addr) +
           " during link down did not get SLVERR");
    return;
  }
  if (op->link_cut && op->write) {
    const bool dropped = op->cut_short;
    if (dropped && op->bresp != Resp::slverr)
      fail(host_name(host) + ": write to " + hex(op->addr) + " cut by the link going down got OKAY");
    if (!dropped && op->bresp != Resp::okay && op->record != -2)
      fail(host_name(host) + ": write to " + hex(op->addr) + " complete before the link went down lost its OKAY");
    return;
  }
  if (op->link_cut) {
    state.pending_reads.erase(op.get());
    return;
  }

  // responses of faulted accesses
  if (op->record == -2) {
    if (op->write) {
      if (op->bresp != Resp::slverr)
        fail(host_name(host) + ": faulted write to " + hex(op->addr) + " got B " +
             std::to_string(static_cast<int>(op->bresp)) + ", not SLVERR");
    } else {
      for (size_t beat = 0; beat < op->rresp.size(); ++beat) {
        if (op->rresp[beat] != Resp::slverr)
          fail(host_name(host) + ": faulted read of " + hex(op->addr) + " beat " + std::to_string(beat) +
               " is not SLVERR");
      }
      for (uint8_t byte : op->rdata) {
        if (byte) {
          fail(host_name(host) + ": faulted read of " + hex(op->addr) + " returned nonzero data");
          break;
        }
      }
    }
    return;
  }

  if (op->write) {
    if (op->bresp != Resp::okay)
      fail(host_name(host) + ": write to " + hex(op->addr) + " bar " + std::to_string(op->user) + " got B " +
           std::to_string(static_cast<int>(op->bresp)) + ", expected OKAY");
    return;
  }

  if (op->user == 0) {
    check_register_read(host, op);
    return;
  }

  // memory read data
  auto found = state.pending_reads.find(op.get());
  for (size_t beat = 0; beat < op->rresp.size(); ++beat) {
    if (op->rresp[beat] != Resp::okay && !read_errors_expected) {
      fail(host_name(host) + ": read of " + hex(op->addr) + " beat " + std::to_string(beat) + " got resp " +
           std::to_string(static_cast<int>(op->rresp[beat])));
      return;
    }
  }
  if (found == state.pending_reads.end()) return;
  const ExpectedRead& expected = found->second;
  for (size_t byte = 0; byte < expected.value.size() && byte < op->rdata.size(); ++byte) {
    if (op->rresp[byte / 32] != Resp::okay) continue;
    const int64_t writer = expected.writer[byte];
    if (op->rdata[byte] != expected.value[byte]) {
      fail(host_name(host) + ": read id " + hex(op->id) + " of " + hex(op->addr) + " byte " + std::to_string(byte) +
           " is " + hex(op->rdata[byte]) + ", expected " + hex(expected.value[byte]) +
           (writer >= 0 ? " from write #" + std::to_string(writer & 0xFFFFFFFFFF) : " (never written)"));
      break;
    }
  }
  state.pending_reads.erase(found);
}

void Scoreboard::check_register_read(int host, const OpPtr& op) {
  const uint32_t offset = op->addr & 0xFFF;
  const uint32_t lane = (offset >> 2) & 7;
  if (op->rresp.empty() || op->rresp[0] != Resp::okay) {
    fail(host_name(host) + ": register read at " + hex(offset) + " did not get OKAY");
    return;
  }
  for (int byte = 0; byte < 32; ++byte) {
    if (byte / 4 != static_cast<int>(lane) && op->rdata[byte] != 0) {
      fail(host_name(host) + ": register read at " + hex(offset) + " has nonzero data outside lane " +
           std::to_string(lane));
      return;
    }
  }
  const uint32_t value = lane_word(op->rdata, offset);
  if (offset == reg::kId && value != reg::kBlockId)
    fail(host_name(host) + ": ID reads " + hex(value) + ", expected " + hex(reg::kBlockId));
  if (offset == reg::kHostInfo && (value & 3) != static_cast<uint32_t>(host))
    fail(host_name(host) + ": HOST_INFO reads " + hex(value));

  if (offset >= reg::kFlushSync && offset < reg::kFlushSync + 4 * kGroups) {
    const int group = (offset - reg::kFlushSync) / 4;
    GroupState& state = groups_[host][group];
    auto flush = std::find_if(state.flushes.rbegin(), state.flushes.rend(),
                              [&](const Flush& entry) { return entry.sync && entry.order == op->order; });
    if (flush == state.flushes.rend()) return;
    const uint32_t seq = value & 0xFFFF;
    const uint32_t status = (value >> 16) & 0xFF;
    if (seq != flush->seq) {
      fail(host_name(host) + " group " + std::to_string(group) + ": FLUSH_SYNC returned sequence " +
           std::to_string(seq) + ", expected " + sequence_name(flush->number));
      return;
    }
    if (status == 1) {
      ++success_flushes_;
      check_flush_success(host, group, *flush, "FLUSH_SYNC", op->done_cycle);
    } else if (status == 2) {
      ++error_flushes_;
      if (!persistent_errors_expected)
        fail(host_name(host) + " group " + std::to_string(group) + ": FLUSH_SYNC sequence " + std::to_string(seq) +
             " reports error with no memory error injected");
    } else {
      fail(host_name(host) + " group " + std::to_string(group) + ": FLUSH_SYNC status " + std::to_string(status));
    }
  }
}

void Scoreboard::mem_write(const MemWrite& write) {
  int host = -1;
  for (int candidate = 0; candidate < kHosts; ++candidate) {
    const auto& expected = hosts_[candidate].expected;
    if (!expected.empty() && expected.front().addr == write.addr) {
      host = candidate;
      if (expected.front().bytes == write.bytes) break;
    }
  }
  if (host < 0 || hosts_[host].expected.front().bytes != write.bytes) {
    // writes accepted before WIN_CLR_EN that never reached memory were refused in a late lookup
    for (int candidate = 0; candidate < kHosts; ++candidate) {
      auto& expected = hosts_[candidate].expected;
      size_t position = 0;
      while (position < expected.size()) {
        const HostWrite& entry = hosts_[candidate].writes[expected[position].write];
        if (!entry.op->may_miss || entry.segments_written != 0) break;
        ++position;
      }
      if (position == 0 || position >= expected.size()) continue;
      if (expected[position].addr != write.addr || expected[position].bytes != write.bytes) continue;
      std::vector<int64_t> skipped;
      for (size_t index = 0; index < position; ++index) {
        if (skipped.empty() || skipped.back() != expected[index].write) skipped.push_back(expected[index].write);
      }
      for (int64_t index : skipped) late_miss(candidate, hosts_[candidate].writes[index].op);
      host = candidate;
      break;
    }
  }
  if (host < 0) {
    std::string heads;
    for (int candidate = 0; candidate < kHosts; ++candidate) {
      const auto& expected = hosts_[candidate].expected;
      heads += " " + (expected.empty() ? std::string("-") : hex(expected.front().addr));
    }
    fail("memory write to " + hex(write.addr) + " at cycle " + std::to_string(write.last_cycle) +
         " is not the next write of any host (next per host:" + heads + ")");
    return;
  }

  HostState& state = hosts_[host];
  const Segment segment = state.expected.front();
  state.expected.pop_front();
  HostWrite& entry = state.writes[segment.write];
  if (write.id != static_cast<uint32_t>(host)) {
    fail(host_name(host) + " write #" + std::to_string(segment.write) + ": memory AWID " + hex(write.id) +
         " is not the host number");
  } else if (write.len != segment.len) {
    fail(host_name(host) + " write #" + std::to_string(segment.write) + ": memory burst at " + hex(write.addr) +
         " has " + std::to_string(write.len + 1) + " beats, expected " + std::to_string(segment.len + 1));
  } else if (write.bytes != segment.bytes) {
    std::string where = "byte count " + std::to_string(write.bytes.size()) + " vs " +
                        std::to_string(segment.bytes.size());
    for (size_t index = 0; index < std::min(write.bytes.size(), segment.bytes.size()); ++index) {
      if (write.bytes[index] != segment.bytes[index]) {
        where = "at " + hex(write.bytes[index].first) + " got " + hex(write.bytes[index].second) + ", expected " +
                hex(segment.bytes[index].second) + " at " + hex(segment.bytes[index].first);
        break;
      }
    }
    fail(host_name(host) + " write #" + std::to_string(segment.write) + ": memory data differs, " + where);
  } else if (write.persistent != entry.persistent) {
    fail(host_name(host) + " write #" + std::to_string(segment.write) + ": AWUSER persistent is " +
         std::to_string(write.persistent));
  }

  SegmentDone done;
  done.serial = write.serial;
  done.block = write.addr & ~uint64_t{255};
  for (const auto& byte : write.bytes) {
    const uint64_t bit = byte.first - done.block;
    if (bit < 256) done.mask[bit / 64] |= uint64_t{1} << (bit % 64);
  }
  entry.done.push_back(done);
  ++entry.segments_written;
  if (entry.segments_written == entry.segments) entry.previous.clear();
  segment_by_serial_[write.serial] = {host, segment.write};
}

void Scoreboard::mem_b(const MemWrite& write) {
  auto found = segment_by_serial_.find(write.serial);
  if (found == segment_by_serial_.end()) return;
  const int host = found->second.first;
  HostWrite& entry = hosts_[host].writes[found->second.second];
  ++entry.segments_b;
  entry.last_b_cycle = write.b_cycle;
  if (write.resp != Resp::okay) {
    if (entry.error_b_cycle == 0) entry.error_b_cycle = write.b_cycle;
    entry.error = true;
  }
  segment_by_serial_.erase(found);
}

uint64_t Scoreboard::host_write_b_cycle(int host, int64_t record) const {
  if (record < 0 || record >= static_cast<int64_t>(hosts_[host].writes.size())) return 0;
  const HostWrite& entry = hosts_[host].writes[record];
  return entry.segments_b == entry.segments ? entry.last_b_cycle : 0;
}

size_t Scoreboard::dropped_writes(int host, int group) const {
  size_t count = 0;
  for (const HostWrite& write : hosts_[host].writes) {
    if (write.dropped && write.persistent && write.group == group) ++count;
  }
  return count;
}

void Scoreboard::mem_read(const MemRead& read) {
  const uint64_t first = read.addr & ~uint64_t{63};
  const uint64_t last = first + 64ull * read.len + 63;
  for (HostState& state : hosts_) {
    for (auto* list : {&state.reads, &state.optional_reads}) {
      for (auto segment = list->begin(); segment != list->end(); ++segment) {
        if (segment->first == first && segment->last == last) {
          list->erase(segment);
          return;
        }
      }
    }
  }
  fail("memory read of " + hex(read.addr) + " (" + std::to_string(read.len + 1) +
       " beats) matches no read accepted from a host");
}

void Scoreboard::host_memory_write(const LandedWrite& write) {
  const int host = write.host;
  const uint64_t first = write.bytes.empty() ? write.addr : write.bytes.front().first;

  // firmware traffic
  if (!(write.id & 0x100)) {
    auto& expected = outbound_[host];
    for (auto entry = expected.begin(); entry != expected.end(); ++entry) {
      if (entry->first == write.id && entry->second == write.bytes) {
        expected.erase(entry);
        return;
      }
    }
    fail(host_name(host) + " received firmware write id " + hex(write.id) + " to " + hex(write.addr) + " (" +
         std::to_string(write.bytes.size()) + " bytes) that firmware did not send there");
    return;
  }

  // flush record
  const uint32_t group_field = write.bytes.size() > 2 ? write.bytes[2].second : 0;
  for (int group = 0; group < kGroups; ++group) {
    GroupState& state = groups_[host][group];
    // a record already issued when the link went down still lands at the address of that time
    const bool old_address = first == state.old_record_addr && first != state.record_addr;
    if (first != state.record_addr && !old_address) continue;
    if (group_field != static_cast<uint32_t>(group) && group_field < kGroups &&
        first == groups_[host][group_field].record_addr)
      continue;
    if (write.bytes.size() != 16) {
      fail(host_name(host) + " group " + std::to_string(group) + ": record write has " +
           std::to_string(write.bytes.size()) + " bytes");
      return;
    }
    uint32_t words[4] = {0, 0, 0, 0};
    for (int byte = 0; byte < 16; ++byte) {
      if (write.bytes[byte].first != state.record_addr + byte) {
        fail(host_name(host) + ": record bytes are not contiguous");
        return;
      }
      words[byte / 4] |= uint32_t{write.bytes[byte].second} << (8 * (byte % 4));
    }
    const uint32_t tag = words[0] & 0xFFFF;
    const uint32_t record_group = (words[0] >> 16) & 0xFF;
    const uint32_t status = words[0] >> 24;
    const uint32_t seq = words[1];
    const std::string where = host_name(host) + " group " + std::to_string(group) + " record seq " +
                              std::to_string(seq) + ": ";
    if (write.id != 0x100 || write.len != 0 || write.size != 5)
      return fail(where + "AWID " + hex(write.id) + " AWLEN " + std::to_string(write.len) + " AWSIZE " +
                  std::to_string(write.size) + ", expected 0x100, 0 and 5");
    if (record_group != static_cast<uint32_t>(group)) return fail(where + "group field " + std::to_string(record_group));
    if (words[2] != static_cast<uint32_t>(host)) return fail(where + "host field " + std::to_string(words[2]));
    if (words[3] != 0 || seq > 0xFFFF) return fail(where + "reserved bits set");

    // The batch starts after the last record and ends at a FLUSH_REQ that can have completed, and flushes complete
    // in order. Only a full wrap of completed flushes with no record between them could give a sequence two
    // matches, and the record is then refused rather than guessed.
    int64_t open_write = -1;
    const uint64_t complete = last_complete_flush(host, group, open_write);
    const uint64_t first = state.last_record + 1 + ((seq - (state.last_record + 1)) & 0xFFFF);
    uint64_t number = 0;
    for (uint64_t count = first; count <= complete; count += 0x10000) {
      if (state.flushes[count - 1].sync) continue;
      if (number != 0)
        return fail(where + "matches flushes " + std::to_string(number) + " and " + std::to_string(count) +
                    ", which both completed with no record between them");
      number = count;
    }
    if (number == 0) {
      for (uint64_t count = first; count <= state.issued; count += 0x10000) {
        if (!state.flushes[count - 1].sync)
          return fail(where + "names flush " + sequence_name(count) + " while persistent write #" +
                      std::to_string(open_write) + " of an epoch it covers has no memory B yet");
      }
      const uint64_t back = (state.last_record - seq) & 0xFFFF;
      if (back < state.last_record && !state.flushes[state.last_record - back - 1].sync)
        return fail(where + "follows record seq " + sequence_name(state.last_record));
      return fail(where + "no FLUSH_REQ was given this sequence");
    }
    const Flush& flush = state.flushes[number - 1];
    if (old_address && number > state.silent)
      return fail(where + "went to the record address from before the link went down");
    if (tag != flush.tag) return fail(where + "tag " + hex(tag) + ", expected " + hex(flush.tag));
    state.last_record = number;
    state.last_record_aw_cycle = write.aw_cycle;
    state.last_record_status = status;
    state.statuses[number] = status;
    ++state.records;
    if (status == 1) {
      ++success_flushes_;
      check_flush_success(host, group, flush, "record", write.last_cycle);
    } else if (status == 2) {
      ++error_flushes_;
      if (!persistent_errors_expected) fail(where + "error status with no memory error injected");
    } else {
      fail(where + "status " + std::to_string(status));
    }
    return;
  }

  // msi-x message
  for (int vector = 0; vector < 2 * kVectors; ++vector) {
    const MsixEntry& entry =
        vector < kVectors ? hosts_[host].msix[vector] : hosts_[host].old_msix[vector - kVectors];
    if (entry.masked || entry.addr != first) continue;
    uint32_t data = 0;
    for (size_t byte = 0; byte < write.bytes.size() && byte < 4; ++byte)
      data |= uint32_t{write.bytes[byte].second} << (8 * byte);
    if (write.id != 0x101 || write.len != 0 || write.size != 5) {
      fail(host_name(host) + " vector " + std::to_string(vector) + ": message AWID " + hex(write.id) + " AWLEN " +
           std::to_string(write.len) + " AWSIZE " + std::to_string(write.size) + ", expected 0x101, 0 and 5");
      return;
    }
    if (write.bytes.size() != 4 || data != entry.data) {
      fail(host_name(host) + " vector " + std::to_string(vector) + ": message of " +
           std::to_string(write.bytes.size()) + " bytes, data " + hex(data) + ", expected " + hex(entry.data));
      return;
    }
    if (vector >= kVectors) return;
    ++messages_[host][vector];
    if (vector < kGroups && messages_[host][vector] > groups_[host][vector].records)
      fail(host_name(host) + " vector " + std::to_string(vector) + ": message without a record before it");
    return;
  }

  fail(host_name(host) + " received a write to " + hex(write.addr) + " (" + std::to_string(write.bytes.size()) +
       " bytes, id " + hex(write.id) + ") that is none of its own records or messages");
}

void Scoreboard::link_down(int host, const std::vector<OpPtr>& in_flight) {
  HostState& state = hosts_[host];
  link_down_[host] = true;
  link_fell_[host] = true;

  // writes whose last W beat is not in yet are dropped, newest first so that the shadow unwinds in order
  std::vector<int64_t> dropped;
  for (const OpPtr& op : in_flight) {
    op->link_cut = true;
    if (op->write && op->beats_sent < op->len + 1) op->cut_short = true;
    if (op->write && op->record >= 0 && op->beats_sent < op->len + 1) dropped.push_back(op->record);
  }
  std::sort(dropped.rbegin(), dropped.rend());
  for (int64_t index : dropped) {
    HostWrite& write = state.writes[index];
    write.dropped = true;
    write.error = true;
    write.segments_b = write.segments;
    for (auto byte = write.previous.rbegin(); byte != write.previous.rend(); ++byte) {
      if (byte->second.second < 0) {
        shadow_.erase(byte->first);
      } else {
        shadow_[byte->first] = byte->second;
      }
    }
    write.previous.clear();
  }
  std::deque<Segment> kept;
  for (Segment& segment : state.expected) {
    if (!state.writes[segment.write].dropped) kept.push_back(std::move(segment));
  }
  state.expected = std::move(kept);

  // reads in flight may or may not reach memory
  state.optional_reads.insert(state.optional_reads.end(), state.reads.begin(), state.reads.end());
  state.reads.clear();

  // register file back to reset values, except GRP_ERR and the sequence numbers
  for (GroupState& group : groups_[host]) {
    group.old_record_addr = group.record_addr;
    group.record_addr = 0;
    group.coalesce = 0;
    group.silent = group.issued;
  }
  state.old_msix = state.msix;
  for (MsixEntry& entry : state.msix) entry = MsixEntry{};
  faults_[host].clear();
}

void Scoreboard::snapshot(const PersistImage& image, uint64_t cycle) {
  ++snapshots_;
  for (int host = 0; host < kHosts; ++host) {
    for (int group = 0; group < kGroups; ++group) {
      GroupState& state = groups_[host][group];
      for (size_t position = state.snapshot_checked; position < state.proven_writes; ++position) {
        const HostWrite& write = hosts_[host].writes[state.writes[position]];
        if (write.error) continue;
        for (const SegmentDone& segment : write.done) {
          for (int bit = 0; bit < 256; ++bit) {
            if (!((segment.mask[bit / 64] >> (bit % 64)) & 1)) continue;
            uint64_t writer = 0;
            if (!image.read(segment.block + bit, nullptr, &writer) || writer < segment.serial) {
              fail("power-fail snapshot at cycle " + std::to_string(cycle) + " lacks byte " +
                   hex(segment.block + bit) + " of " + host_name(host) + " write #" +
                   std::to_string(state.writes[position]) + " in group " + std::to_string(group) +
                   ", covered by a success status");
              return;
            }
          }
        }
      }
      state.snapshot_checked = state.proven_writes;
    }
  }
}

bool Scoreboard::settled() const {
  for (int host = 0; host < kHosts; ++host) {
    if (!hosts_[host].expected.empty()) return false;
    for (const GroupState& group : groups_[host]) {
      if (group.last_request > group.last_record && group.last_request > group.silent) return false;
    }
  }
  return true;
}

void Scoreboard::end_checks(const ByteMemory& memory, const PersistImage& image, uint64_t cycle) {
  // final image: every byte holds the last write of its host
  if (check_data) {
    for (const auto& byte : shadow_) {
      const uint8_t value = memory.read(byte.first);
      if (value != byte.second.first) {
        fail("memory byte " + hex(byte.first) + " ends as " + hex(value) + ", expected " + hex(byte.second.first) +
             " from " + host_name(static_cast<int>(byte.second.second >> 40)) + " write #" +
             std::to_string(byte.second.second & 0xFFFFFFFFFF));
        return;
      }
    }
  }
  snapshot(image, cycle);

  for (int host = 0; host < kHosts; ++host) {
    const HostState& state = hosts_[host];
    if (!outbound_[host].empty())
      fail(host_name(host) + ": " + std::to_string(outbound_[host].size()) + " firmware writes never arrived");
    if (!state.expected.empty())
      fail(host_name(host) + ": " + std::to_string(state.expected.size()) +
           " write segments never reached memory, first at " + hex(state.expected.front().addr));
    if (!state.reads.empty())
      fail(host_name(host) + ": " + std::to_string(state.reads.size()) + " read segments never reached memory");
    for (int group = 0; group < kGroups; ++group) {
      const GroupState& group_state = groups_[host][group];
      if (group_state.last_request > group_state.last_record && group_state.last_request > group_state.silent)
        fail(host_name(host) + " group " + std::to_string(group) + ": no record for sequence " +
             sequence_name(group_state.last_request) + " (last record " + sequence_name(group_state.last_record) +
             ")");
    }
  }
}

}  // namespace gdv
