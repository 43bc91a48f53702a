#include <algorithm>

#include "gdv_model.h"
#include "gdv_model_util.h"

namespace gdv {
namespace model {

namespace {

uint16_t flush_seq(uint64_t index) { return static_cast<uint16_t>(index + 1); }

// An error whose memory B comes in the cycle of a clear's W handshake or later survives that clear, and one
// whose B comes earlier is cleared. Either outcome is allowed for a B from kClearFreeBefore cycles before the W
// handshake to kClearFreeAfter cycles after it.
constexpr uint64_t kClearFreeBefore = 0;
constexpr uint64_t kClearFreeAfter = 0;

uint64_t cleared_below(uint64_t w_cycle) { return w_cycle > kClearFreeBefore ? w_cycle - kClearFreeBefore : 0; }
uint64_t survives_from(uint64_t w_cycle) { return w_cycle + kClearFreeAfter; }

}  // namespace

void ReferenceModel::add_flush(Request& request, int group_index, uint16_t tag, bool sync, uint64_t cycle) {
  Group& group = hosts_[request.host].groups[group_index];
  Flush flush;
  flush.stream = request.stream;
  flush.handshake = request.ev.cycle;
  flush.tag = tag;
  flush.sync = sync;
  flush.request = request.id;
  flush.accept_cycle = cycle;

  // a FLUSH_SYNC accepted while an earlier FLUSH_REQ waited for its W beat sits behind it
  size_t position = group.flushes.size();
  while (position > 0 && group.flushes[position - 1].stream > flush.stream) --position;
  group.flushes.insert(group.flushes.begin() + position, flush);
  for (size_t index = position; index < group.flushes.size(); ++index) {
    Flush& moved = group.flushes[index];
    moved.index = index;
    moved.seq = flush_seq(index);
    for (uint64_t id : moved.writes) segments_[id].flush = static_cast<int64_t>(index);
  }
  for (Clear& clear : group.clears) {
    if (clear.stream > flush.stream && clear.flush_index >= position) ++clear.flush_index;
  }

  // epoch: writes of the group accepted before it and after the previous flush
  Flush& added = group.flushes[position];
  if (position + 1 < group.flushes.size()) {
    Flush& next = group.flushes[position + 1];
    std::vector<uint64_t> keep;
    for (uint64_t id : next.writes) {
      if (segments_[id].stream < added.stream) {
        added.writes.push_back(id);
        segments_[id].flush = static_cast<int64_t>(position);
      } else {
        keep.push_back(id);
      }
    }
    next.writes = keep;
  } else {
    std::vector<uint64_t> keep;
    for (uint64_t id : group.open_writes) {
      if (segments_[id].stream < added.stream) {
        added.writes.push_back(id);
        segments_[id].flush = static_cast<int64_t>(position);
      } else {
        keep.push_back(id);
      }
    }
    group.open_writes = keep;
  }
  for (uint64_t id : added.writes) {
    const Segment& segment = segments_[id];
    if (segment.dropped || (segment.b_cycle != kNever && segment.b_resp != Resp::okay)) added.epoch_error = true;
  }
  update_flush_ready(request.host, group_index);
}

void ReferenceModel::assign_epoch(Segment& segment) {
  Group& group = hosts_[segment.host].groups[segment.group];
  size_t position = group.flushes.size();
  while (position > 0 && group.flushes[position - 1].stream > segment.stream) --position;
  if (position == group.flushes.size()) {
    group.open_writes.push_back(segment.id);
    return;
  }
  Flush& flush = group.flushes[position];
  flush.writes.push_back(segment.id);
  segment.flush = static_cast<int64_t>(position);
  update_flush_ready(segment.host, segment.group);
}

void ReferenceModel::update_flush_ready(int host, int group_index) {
  Group& group = hosts_[host].groups[group_index];
  for (uint64_t index = group.first_open; index < group.flushes.size(); ++index) {
    Flush& flush = group.flushes[index];
    uint64_t ready = flush.accept_cycle;
    if (index > 0) ready = std::max(ready, group.flushes[index - 1].ready);
    bool open = false;
    for (uint64_t id : flush.writes) {
      const Segment& segment = segments_[id];
      if (segment.dropped) {
        ready = std::max(ready, fall_after(host, segment.lookup_cycle));
        flush.epoch_error = true;
        continue;
      }
      if (segment.b_cycle == kNever) {
        open = true;
        continue;
      }
      ready = std::max(ready, segment.b_cycle);
      if (segment.b_resp != Resp::okay) flush.epoch_error = true;
    }
    if (index > 0 && group.flushes[index - 1].writes_open) open = true;
    flush.writes_open = open;
    flush.ready = ready;
  }
  while (group.first_open < group.flushes.size()) {
    const Flush& flush = group.flushes[group.first_open];
    if (!flush.reported && !(flush.stale && !flush.writes_open)) break;
    if (group.first_open > 0 && group.flushes[group.first_open - 1].writes_open) break;
    ++group.first_open;
  }
}

uint64_t ReferenceModel::clear_record_hi(int host, const Clear& clear) const {
  const uint64_t hi = horizon_after(host, clear.stream, false);
  return hi == kNever ? kNever : hi + kHorizonSlack;
}

// a clear is surely applied by cycle x once the flush it waits for was seen complete before x, or once the
// ring drained before that flush could be placed
bool ReferenceModel::clear_applied_by(int host, int group_index, const Clear& clear, uint64_t cycle) const {
  const Group& group = hosts_[host].groups[group_index];
  if (clear.flush_index < group.flushes.size() && group.flushes[clear.flush_index].observed < cycle) return true;
  uint64_t drained = 0;
  for (uint64_t index = 0; index < clear.flush_index; ++index) {
    if (index >= group.flushes.size() || group.flushes[index].observed == kNever) return false;
    drained = std::max(drained, group.flushes[index].observed);
  }
  if (clear.flush_index < group.flushes.size() && group.flushes[clear.flush_index].accept_cycle <= drained) {
    return false;
  }
  const uint64_t record_hi = clear_record_hi(host, clear);
  return record_hi != kNever && drained + 1 < cycle && record_hi < cycle;
}

// a clear with a later sequence than a pending one is ignored, so the clear in force may be an earlier one still
// pending when the latest was recorded; gives the earliest record cycle of those
uint64_t ReferenceModel::effective_clear_lo(int host, int group_index, size_t latest) const {
  const Group& group = hosts_[host].groups[group_index];
  const Clear& last = group.clears[latest];
  uint64_t lo = last.lo;
  for (size_t index = 0; index < latest; ++index) {
    const Clear& earlier = group.clears[index];
    if (earlier.flush_index >= last.flush_index) continue;
    if (!clear_applied_by(host, group_index, earlier, last.lo)) lo = std::min(lo, earlier.lo);
  }
  return lo;
}

// the clear that counts is the latest one ahead of the flush in stream order, or an earlier one that made it be
// ignored, and its W beat divides the errors it clears from those it keeps
std::set<uint8_t> ReferenceModel::flush_status(int host, int group_index, const Flush& flush, uint64_t by) const {
  const Group& group = hosts_[host].groups[group_index];
  if (flush.epoch_error) return {2};
  const uint64_t complete_lo = flush.ready;
  const uint64_t complete_hi = by;

  size_t latest = group.clears.size();
  for (size_t index = 0; index < group.clears.size(); ++index) {
    if (group.clears[index].stream < flush.stream) latest = index;
  }
  bool may = false;
  bool must = false;
  if (latest == group.clears.size()) {
    for (const ErrorEvent& error : group.errors) {
      if (error.lo <= complete_hi) may = true;
      if (error.hi < complete_lo) must = true;
    }
  } else {
    const Clear& clear = group.clears[latest];
    const uint64_t may_lo = effective_clear_lo(host, group_index, latest);
    uint64_t must_lo = clear.lo;

    // an earlier clear still surely pending when the latest was recorded keeps its own, earlier bit
    const uint64_t latest_hi = clear_record_hi(host, clear);
    for (size_t index = 0; index < latest && latest_hi != kNever; ++index) {
      const Clear& earlier = group.clears[index];
      if (earlier.flush_index >= clear.flush_index) continue;
      bool pending = false;
      for (uint64_t slot = 0; slot < earlier.flush_index && slot < group.flushes.size(); ++slot) {
        if (group.flushes[slot].ready > latest_hi) pending = true;
      }
      if (earlier.flush_index < group.flushes.size() && group.flushes[earlier.flush_index].ready > latest_hi) {
        const uint64_t placed = horizon_after(host, group.flushes[earlier.flush_index].stream, false);
        for (uint64_t slot = 0; slot < earlier.flush_index; ++slot) {
          if (placed != kNever && group.flushes[slot].ready > placed) pending = true;
        }
      }
      if (pending) must_lo = std::min(must_lo, earlier.lo);
    }
    for (const ErrorEvent& error : group.errors) {
      if (error.hi >= cleared_below(may_lo) && error.lo <= complete_hi) may = true;
      if (error.lo >= survives_from(must_lo) && error.hi < complete_lo) must = true;
    }
  }
  if (must) return {2};
  if (!may) return {1};
  return {1, 2};
}

std::set<uint32_t> ReferenceModel::grp_err_values(int host, int group_index, uint64_t from, uint64_t to) const {
  const Group& group = hosts_[host].groups[group_index];
  bool may = false;
  bool must = false;
  for (const ErrorEvent& error : group.errors) {
    if (error.lo > to) continue;
    bool cleared = false;
    bool could_clear = false;
    for (size_t index = 0; index < group.clears.size(); ++index) {
      const Clear& clear = group.clears[index];
      if (clear.lo > to) continue;
      if (survives_from(clear.lo) > error.lo) could_clear = true;
      if (cleared_below(clear.lo) > error.hi && clear_applied_by(host, group_index, clear, from) &&
          cleared_below(effective_clear_lo(host, group_index, index)) > error.hi) {
        cleared = true;
      }
    }
    if (!cleared) may = true;
    if (error.hi < from && !could_clear) must = true;
  }
  if (must) return {1};
  if (!may) return {0};
  return {0, 1};
}

bool ReferenceModel::grp_seq_ok(int host, int group_index, const Request& request, uint32_t value, uint64_t from,
                                uint64_t to, std::string& expected) const {
  const Group& group = hosts_[host].groups[group_index];
  uint64_t assigned_lo = 0;
  uint64_t assigned_hi = 0;
  uint64_t done_lo = 0;
  uint64_t done_hi = 0;
  bool in_order = true;
  for (const Flush& flush : group.flushes) {
    if (flush.stream < request.stream) ++assigned_lo;
    if (flush.accept_cycle <= to) ++assigned_hi;
    if (flush.observed < from && in_order) ++done_lo;
    if (flush.observed >= from) in_order = false;
  }
  for (const Flush& flush : group.flushes) {
    if (flush.writes_open || flush.ready >= to) break;
    ++done_hi;
  }
  done_hi = std::min(done_hi, assigned_hi);
  const uint32_t assigned = value & 0xFFFF;
  const uint32_t done = value >> 16;
  bool ok_assigned = false;
  for (uint64_t count = assigned_lo; count <= assigned_hi; ++count) ok_assigned |= (count & 0xFFFF) == assigned;
  bool ok_done = false;
  for (uint64_t count = done_lo; count <= done_hi; ++count) ok_done |= (count & 0xFFFF) == done;
  expected = "assigned " + std::to_string(assigned_lo) + ".." + std::to_string(assigned_hi) + ", completed " +
             std::to_string(done_lo) + ".." + std::to_string(done_hi);
  return ok_assigned && ok_done;
}

void ReferenceModel::flush_reported(int host, int group_index, Flush& flush, uint64_t cycle, uint8_t status) {
  Group& group = hosts_[host].groups[group_index];
  flush.reported = true;
  flush.status = status;
  // observed never falls with the index, so the walk down stops at the first flush already seen by this cycle
  for (uint64_t index = flush.index + 1; index-- > 0;) {
    if (group.flushes[index].observed <= cycle) break;
    group.flushes[index].observed = cycle;
  }
  if (status == 1) success_unchecked_.push_back({host, {group_index, flush.index}});
  note_horizon(host, flush.stream, cycle, false);
  update_flush_ready(host, group_index);
}

void ReferenceModel::add_obligation(int host, int vector, uint64_t cycle, bool definite) {
  if (link_down_at(host, cycle)) return;
  Obligation& obligation = hosts_[host].obligations[vector];
  if (obligation.count == 0) obligation.first = cycle;
  ++obligation.count;
  obligation.definite |= definite;
  const std::vector<uint32_t> masks = cell_values(hosts_[host].msix_mask[vector], cycle, kNever, 5, 0);
  if (std::find(masks.begin(), masks.end(), 1u) != masks.end()) cell_hw(hosts_[host].pba[vector], cycle, kNever, 1);
}

void ReferenceModel::check_record(int host, const AddrEvent& aw, const WideWEvent& w) {
  ++checked_.records;
  const uint64_t cycle = aw.cycle;
  const int lane = static_cast<int>((aw.addr >> 4) & 1);
  const uint8_t* bytes = w.data.data() + lane * 16;
  const uint32_t word0 = word_at(bytes);
  const uint32_t word1 = word_at(bytes + 4);
  const uint32_t word2 = word_at(bytes + 8);
  const uint32_t word3 = word_at(bytes + 12);
  const uint16_t tag = word0 & 0xFFFF;
  const int group_index = (word0 >> 16) & 0xFF;
  const uint8_t status = word0 >> 24;
  const uint16_t seq = word1 & 0xFFFF;
  std::string context = "host " + std::to_string(host) + " record at " + hex(aw.addr) + " {group " +
                        std::to_string(group_index) + ", tag " + hex(tag) + ", sequence " + std::to_string(seq) +
                        ", status " + std::to_string(status) + "}";

  if (aw.len != 0 || aw.size != 5 || aw.burst != 1) fail(cycle, context + ": AW is not one INCR beat of size 5");
  if ((aw.addr & 0xF) != 0) fail(cycle, context + ": address not 16-byte aligned");
  const uint32_t strobe = 0xFFFFu << (16 * lane);
  if (w.strb != strobe || !w.last) fail(cycle, context + ": strobes " + hex(w.strb) + ", expected " + hex(strobe));
  if ((word1 >> 16) != 0 || word2 != uint32_t(host) || word3 != 0) {
    fail(cycle, context + ": words 1 to 3 are " + hex(word1) + " " + hex(word2) + " " + hex(word3) +
                    ", expected the sequence, the host number and zero");
  }
  if (group_index >= kGroups) {
    fail(cycle, context + ": no such group");
    return;
  }
  Group& group = hosts_[host].groups[group_index];

  // The record covers the FLUSH_REQs after the previous record up to the one it names, which must be able to have
  // completed by now. Completion is in order, so the sequence is matched within that prefix, and a second match a
  // full wrap later is refused rather than guessed.
  uint64_t complete = group.last_record + 1;
  while (complete < group.flushes.size() && !group.flushes[complete].writes_open &&
         group.flushes[complete].ready < cycle) {
    ++complete;
  }
  int64_t named = -1;
  for (uint64_t index = group.last_record + 1; index < complete; ++index) {
    const Flush& flush = group.flushes[index];
    if (flush.sync || flush.seq != seq) continue;
    if (named >= 0) {
      fail(cycle, context + ": matches the FLUSH_REQs accepted at " +
                      std::to_string(group.flushes[named].accept_cycle) + " and " +
                      std::to_string(flush.accept_cycle) + ", which both completed with no record between them");
      return;
    }
    named = static_cast<int64_t>(index);
  }
  for (uint64_t index = complete; named < 0 && index < group.flushes.size(); ++index) {
    const Flush& flush = group.flushes[index];
    if (!flush.sync && flush.seq == seq) named = static_cast<int64_t>(index);
  }
  if (named < 0) {
    std::string next = "none pending";
    for (uint64_t index = group.last_record + 1; index < group.flushes.size(); ++index) {
      if (!group.flushes[index].sync) {
        next = std::to_string(group.flushes[index].seq);
        break;
      }
    }
    fail(cycle, context + ": no pending FLUSH_REQ has that sequence (next expected " + next + ")");
    return;
  }
  Flush& last = group.flushes[named];
  context += " for the FLUSH_REQ accepted at " + std::to_string(last.accept_cycle);
  if (tag != last.tag) fail(cycle, context + ": tag differs from the request's " + hex(last.tag));
  if (last.stale && last.ready >= fall_after(host, last.accept_cycle)) {
    fail(cycle, context + ": the flush completed after a link-down and must stay silent");
  }
  if (last.writes_open || last.ready >= cycle) {
    fail(cycle, context + ": sent before every write of its epoch had its memory B");
  }

  int covered = 0;
  for (uint64_t index = group.last_record + 1; index <= uint64_t(named); ++index) {
    Flush& flush = group.flushes[index];
    if (flush.sync || (flush.stale && index != uint64_t(named))) continue;
    ++covered;
    const std::set<uint8_t> allowed = flush_status(host, group_index, flush, cycle);
    if (!allowed.count(status)) {
      fail(cycle, context + ": status " + std::to_string(status) + " but sequence " + std::to_string(flush.seq) +
                      " must report " + std::to_string(*allowed.begin()) +
                      (flush.epoch_error ? " (a write of its epoch failed)" : " (GRP_ERR)"));
    }
  }
  if (covered > 1) {
    const std::vector<uint32_t> timers =
        cell_values(group.coalesce, group.flushes[group.last_record + 1].accept_cycle, cycle, host, last.stream);
    if (std::all_of(timers.begin(), timers.end(), [](uint32_t value) { return (value & 0xFFFF) == 0; })) {
      fail(cycle, context + ": covers " + std::to_string(covered) + " flushes with GRP_COALESCE 0");
    }
  }

  // address held when the record is sent
  const uint64_t from = last.accept_cycle;
  const std::vector<uint32_t> lows = cell_values(group.record_lo, from, cycle, host, last.stream);
  const std::vector<uint32_t> highs = cell_values(group.record_hi, from, cycle, host, last.stream);
  bool address_ok = false;
  for (uint32_t low : lows) {
    for (uint32_t high : highs) address_ok |= aw.addr == ((uint64_t(high) << 32) | (low & ~0xFu));
  }
  if (!address_ok) {
    fail(cycle, context + ": address differs from GRP_RECORD (" +
                    hex((uint64_t(highs.empty() ? 0 : highs.back()) << 32) | (lows.empty() ? 0 : lows.back())) + ")");
  }

  for (uint64_t index = group.last_record + 1; index <= uint64_t(named); ++index) {
    Flush& flush = group.flushes[index];
    if (flush.sync || (flush.stale && index != uint64_t(named))) continue;
    flush_reported(host, group_index, flush, cycle, status);
  }
  group.last_record = named;
  add_obligation(host, group_index, cycle, true);
}

void ReferenceModel::check_message(int host, const AddrEvent& aw, const WideWEvent& w) {
  ++checked_.messages;
  const uint64_t cycle = aw.cycle;
  const int lane = static_cast<int>((aw.addr >> 2) & 7);
  const uint32_t data = word_at(w.data.data() + lane * 4);
  std::string context = "host " + std::to_string(host) + " MSI-X message to " + hex(aw.addr) + " data " + hex(data);
  if (aw.len != 0 || aw.size != 5 || aw.burst != 1) fail(cycle, context + ": AW is not one INCR beat of size 5");
  const uint32_t strobe = 0xFu << (4 * lane);
  if (w.strb != strobe || !w.last) fail(cycle, context + ": strobes " + hex(w.strb) + ", expected " + hex(strobe));

  HostState& state = hosts_[host];
  int match = -1;
  int pending = -1;
  for (int vector = 0; vector < kVectors && match < 0; ++vector) {
    Obligation& obligation = state.obligations[vector];
    if (obligation.count == 0) continue;
    pending = vector;
    const uint64_t from = obligation.first;
    const std::vector<uint32_t> lows = cell_values(state.msix_addr_lo[vector], from, cycle, 5, 0);
    const std::vector<uint32_t> highs = cell_values(state.msix_addr_hi[vector], from, cycle, 5, 0);
    const std::vector<uint32_t> datas = cell_values(state.msix_data[vector], from, cycle, 5, 0);
    const std::vector<uint32_t> masks = cell_values(state.msix_mask[vector], from, cycle, 5, 0);
    bool address_ok = false;
    for (uint32_t low : lows) {
      for (uint32_t high : highs) address_ok |= aw.addr == ((uint64_t(high) << 32) | (low & ~3u));
    }
    const bool data_ok = std::find(datas.begin(), datas.end(), data) != datas.end();
    const bool unmasked = std::find(masks.begin(), masks.end(), 0u) != masks.end();
    if (address_ok && data_ok && unmasked) match = vector;
  }
  if (match < 0) {
    fail(cycle, context + (pending < 0 ? ": no vector has an event pending"
                                       : ": matches no pending vector's address, data and mask"));
    return;
  }
  state.obligations[match] = Obligation();
}

}  // namespace model
}  // namespace gdv
