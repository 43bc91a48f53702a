#include <cstdio>

#include "gdv_scoreboard.h"

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string host_name(int host) { return "host " + std::to_string(host); }

std::string group_name(int host, int group) { return host_name(host) + " group " + std::to_string(group); }

// word positions of the drain log
constexpr int kWordSignature = 0;
constexpr int kWordCount = 2;
constexpr int kWordFlags = 3;
constexpr int kWordErrors = 6;
constexpr int kWordTrackers = 7;
constexpr int kWordBusy = 8;
constexpr int kWordSequences = 16;
constexpr uint32_t kLogSignature = 0x47444C47;
constexpr uint32_t kFlagClean = 1u << 4;

// the flush count n in [0, limit] whose low 16 bits are field, the highest if several, or -1
int64_t unwrap(uint32_t field, uint64_t limit) {
  int64_t found = -1;
  for (uint64_t count = field & 0xFFFF; count <= limit; count += 0x10000) found = static_cast<int64_t>(count);
  return found;
}

}  // namespace

void Scoreboard::quiesce_request(bool high, uint64_t cycle) {
  if (high) {
    const uint64_t count = quiesce_.count + 1;
    quiesce_ = Quiesce{};
    quiesce_.rise = cycle;
    quiesce_.count = count;
  } else if (quiesce_.rise != kNone && quiesce_.fall == kNone) {
    quiesce_.fall = cycle;
  }
}

void Scoreboard::quiesce_ack(bool high, uint64_t cycle) {
  if (high && quiesce_.rise != kNone && quiesce_.fall == kNone && quiesce_.ack == kNone) quiesce_.ack = cycle;
}

// no host AW or AR handshake from the drain point, the cycle after the request rises, to the cycle it falls
void Scoreboard::check_drain_point(int host, const AxiOp& op) {
  if (quiesce_.rise == kNone || op.accept_cycle <= quiesce_.rise) return;
  if (quiesce_.fall != kNone && op.accept_cycle > quiesce_.fall) return;
  fail(host_name(host) + (op.write ? " AW" : " AR") + " handshake at cycle " + std::to_string(op.accept_cycle) +
       " for " + hex(op.addr) + " while quiesced (drain point " + std::to_string(quiesce_.rise + 1) + ")");
}

void Scoreboard::log_beat(const MemWEvent& beat) {
  if (quiesce_.beats == 0) quiesce_.log_complete = false;
  if (quiesce_.beats < 2) {
    std::copy(beat.data.begin(), beat.data.end(), quiesce_.log.begin() + kMemBeatBytes * quiesce_.beats);
  }
  ++quiesce_.beats;
  if (!beat.last) return;
  if (quiesce_.beats != 2) {
    fail("drain log burst of " + std::to_string(quiesce_.beats) + " beats at cycle " + std::to_string(beat.cycle));
  } else {
    quiesce_.log_complete = true;
  }
  quiesce_.beats = 0;
}

void Scoreboard::drain_snapshot(const PersistImage& image, uint64_t cycle) {
  ++drains_checked_;
  if (quiesce_.rise == kNone) {
    fail("drain snapshot at cycle " + std::to_string(cycle) + " without a quiesce request");
    return;
  }
  if (quiesce_.ack != kNone) check_quiesced_writes(image, cycle);
  if (quiesce_.log_complete) check_drain_log(cycle);
  snapshot(image, cycle);
}

// an acknowledged quiesce claims that every write accepted before the drain point has its memory B, so the
// persistent ones without an error must all be in the snapshot.
void Scoreboard::check_quiesced_writes(const PersistImage& image, uint64_t cycle) {
  for (int host = 0; host < kHosts; ++host) {
    std::vector<HostWrite>& writes = hosts_[host].writes;
    size_t& index = quiesce_checked_[host];
    for (; index < writes.size(); ++index) {
      const HostWrite& write = writes[index];
      if (write.op->accept_cycle > quiesce_.rise) break;
      if (!write.persistent || write.dropped || write.missed) continue;
      if (write.op->may_miss && write.segments_written == 0) continue;
      const std::string name = host_name(host) + " persistent write #" + std::to_string(index) + " to " +
                               hex(write.op->addr) + " accepted at " + std::to_string(write.op->accept_cycle);
      if (write.segments_b != write.segments) {
        fail("quiesce acknowledged at cycle " + std::to_string(quiesce_.ack) + ", but " + name +
             " has no memory B at the drain snapshot");
        return;
      }
      if (write.error) continue;
      for (const SegmentDone& segment : write.done) {
        for (int bit = 0; bit < 256; ++bit) {
          if (!((segment.mask[bit / 64] >> (bit % 64)) & 1)) continue;
          uint64_t writer = 0;
          if (!image.read(segment.block + bit, nullptr, &writer) || writer < segment.serial) {
            fail("drain snapshot at cycle " + std::to_string(cycle) + " lacks byte " + hex(segment.block + bit) +
                 " of " + name + ", which was accepted before the drain point and got an OKAY memory B");
            return;
          }
        }
      }
    }
  }
}

// the log against what the hosts sent: sequences, statuses, error and busy bits, and every success it shows
void Scoreboard::check_drain_log(uint64_t cycle) {
  auto word = [&](int index) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) value |= uint32_t{quiesce_.log[4 * index + byte]} << (8 * byte);
    return value;
  };
  if (word(kWordSignature) != kLogSignature) {
    fail("drain log signature " + hex(word(kWordSignature)));
    return;
  }
  if ((word(kWordCount) & 0xFFFF) != (quiesce_.count & 0xFFFF)) return;
  const bool clean = (word(kWordFlags) & kFlagClean) != 0;
  if (clean && quiesce_.ack == kNone) {
    fail("drain log shows a clean drain, but the quiesce was never acknowledged");
    return;
  }
  const uint32_t errors = word(kWordErrors);
  if (clean && (word(kWordTrackers) != 0 || word(kWordBusy) != 0)) {
    fail("clean drain log shows trackers " + hex(word(kWordTrackers)) + " and busy " + hex(word(kWordBusy)));
    return;
  }

  for (int host = 0; host < kHosts; ++host) {
    // a FLUSH_REQ cut by a link-down is counted here but never takes a sequence, so such a host's numbers are
    // left to the reference model
    if (link_fell_[host]) continue;
    for (int group = 0; group < kGroups; ++group) {
      GroupState& state = groups_[host][group];
      const int entry = host * kGroups + group;
      const uint32_t sequences = word(kWordSequences + entry);
      const bool last_error = (errors >> entry) & 1;
      const bool error_pending = (errors >> (16 + entry)) & 1;
      const std::string name = "drain log " + group_name(host, group);

      const int64_t assigned = unwrap(sequences & 0xFFFF, state.issued);
      const int64_t completed = unwrap(sequences >> 16, state.issued);
      if (clean ? (assigned != static_cast<int64_t>(state.issued) || completed != assigned)
                : (assigned < 0 || completed < 0 || completed > assigned)) {
        fail(name + ": sequences " + hex(sequences) + " with " + std::to_string(state.issued) + " flushes requested" +
             (clean ? " and a clean drain" : ""));
        return;
      }

      // first persistent write of the group that was lost, by position in the group
      int64_t lost = -1;
      for (size_t position = 0; position < state.writes.size() && lost < 0; ++position) {
        const HostWrite& write = hosts_[host].writes[state.writes[position]];
        if (write.op->accept_cycle <= quiesce_.rise && write.error) lost = static_cast<int64_t>(position);
      }
      if (lost < 0 && (last_error || error_pending)) {
        fail(name + ": last_error " + std::to_string(last_error) + " error_pending " + std::to_string(error_pending) +
             " with no persistent write of the group lost");
        return;
      }
      if (lost >= 0 && clean && !state.clear_seen) {
        const bool covered = completed > 0 && lost < state.flushes[completed - 1].last_write;
        if (!error_pending || (covered && !last_error)) {
          fail(name + ": a persistent write was lost and GRP_ERR never cleared, but the log shows last_error " +
               std::to_string(last_error) + " error_pending " + std::to_string(error_pending));
          return;
        }
      }
      if (completed > 0 && !last_error) {
        check_flush_success(host, group, state.flushes[completed - 1], "drain log", cycle);
      }
    }
  }
}

}  // namespace gdv
