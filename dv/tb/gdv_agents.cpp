#include "gdv_agents.h"

#include <cstdio>

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

OpPtr make_write(uint32_t id, uint64_t addr, const std::vector<uint8_t>& bytes, uint8_t user) {
  auto op = std::make_shared<AxiOp>();
  op->write = true;
  op->id = id;
  op->addr = addr;
  op->user = user;

  // place the payload at its byte lanes, with the first beat starting at addr[4:0]
  const uint64_t first = addr & 31;
  const uint64_t total = first + bytes.size();
  const int beats = static_cast<int>((total + 31) / 32);
  op->len = static_cast<uint8_t>(beats - 1);
  op->data.assign(static_cast<size_t>(beats) * 32, 0);
  op->strb.assign(beats, 0);
  for (size_t index = 0; index < bytes.size(); ++index) {
    const uint64_t lane = first + index;
    op->data[lane] = bytes[index];
    op->strb[lane / 32] |= 1u << (lane % 32);
  }
  return op;
}

OpPtr make_read(uint32_t id, uint64_t addr, int bytes, uint8_t user) {
  auto op = std::make_shared<AxiOp>();
  op->write = false;
  op->id = id;
  op->addr = addr;
  op->user = user;
  const uint64_t total = (addr & 31) + static_cast<uint64_t>(bytes);
  op->len = static_cast<uint8_t>((total + 31) / 32 - 1);
  return op;
}

// master

void AxiMaster::fail(const std::string& what) {
  if (error_.empty()) error_ = name_ + ": " + what;
}

void AxiMaster::reset() {
  pending_.clear();
  w_beats_.clear();
  wait_b_.clear();
  wait_r_.clear();
  in_flight_ = 0;
  order_ = 0;
  aw_valid_ = ar_valid_ = w_valid_ = false;
  b_ready_ = r_ready_ = false;
}

bool AxiMaster::idle() const { return pending_.empty() && w_beats_.empty() && in_flight_ == 0; }

size_t AxiMaster::outstanding() const { return pending_.size() + in_flight_; }

std::string AxiMaster::describe() const {
  const AxiOp* oldest = nullptr;
  for (const auto* queues : {&wait_b_, &wait_r_}) {
    for (const auto& entry : *queues) {
      if (!entry.second.empty() && (!oldest || entry.second.front()->order < oldest->order))
        oldest = entry.second.front().get();
    }
  }
  std::string text = std::to_string(in_flight_) + " in flight, " + std::to_string(pending_.size()) + " not accepted";
  if (oldest) {
    text += ", oldest " + std::string(oldest->write ? "write to " : "read of ") + hex(oldest->addr) + " bar " +
            std::to_string(oldest->user) + " id " + hex(oldest->id) + " accepted at cycle " +
            std::to_string(oldest->accept_cycle);
    if (oldest->write) text += " with " + std::to_string(oldest->beats_sent) + " of " + std::to_string(oldest->len + 1) + " W beats";
  }
  if (!pending_.empty()) {
    text += ", next " + std::string(pending_.front()->write ? "write to " : "read of ") + hex(pending_.front()->addr);
  }
  return text;
}

void AxiMaster::drive(AxiRequestPins& pins) {
  // address channels share one program order
  if (!aw_valid_ && !ar_valid_ && !pending_.empty() && in_flight_ < max_outstanding &&
      !random_.chance(address_gap)) {
    const OpPtr& head = pending_.front();
    if (head->write) {
      aw_valid_ = true;
      for (int beat = 0; beat <= head->len; ++beat) w_beats_.push_back({head, beat});
      if (pair_address && pending_.size() > 1 && !pending_[1]->write && in_flight_ + 1 < max_outstanding)
        ar_valid_ = true;
    } else {
      ar_valid_ = true;
    }
  }

  // write data, possibly ahead of its address
  if (!w_valid_ && !w_beats_.empty() && !random_.chance(w_gap)) {
    const Beat& beat = w_beats_.front();
    if (w_leads_aw || beat.op->accepted) w_valid_ = true;
  }
  b_ready_ = random_.chance(b_ready);
  r_ready_ = random_.chance(r_ready);

  pins.aw_valid = aw_valid_;
  pins.ar_valid = ar_valid_;
  if (aw_valid_) {
    const OpPtr& head = pending_.front();
    pins.aw_id = head->id;
    pins.aw_addr = head->addr;
    pins.aw_len = head->len;
    pins.aw_size = head->size;
    pins.aw_burst = head->burst;
    pins.aw_user = head->user;
  }
  if (ar_valid_) {
    const OpPtr& head = pending_[aw_valid_ ? 1 : 0];
    pins.ar_id = head->id;
    pins.ar_addr = head->addr;
    pins.ar_len = head->len;
    pins.ar_size = head->size;
    pins.ar_burst = head->burst;
    pins.ar_user = head->user;
  }
  pins.w_valid = w_valid_;
  if (w_valid_) {
    const Beat& beat = w_beats_.front();
    std::copy(beat.op->data.begin() + beat.index * 32, beat.op->data.begin() + beat.index * 32 + 32,
              pins.w_data.begin());
    pins.w_strb = beat.op->strb[beat.index];
    pins.w_last = beat.index == beat.op->len;
  }
  pins.b_ready = b_ready_;
  pins.r_ready = r_ready_;
}

void AxiMaster::observe(const AxiResponsePins& pins, uint64_t cycle) {
  // address handshakes, the AW first when both are in one cycle
  const bool aw_taken = aw_valid_ && pins.aw_ready;
  const bool ar_taken = ar_valid_ && pins.ar_ready;
  auto accept = [&](size_t position) {
    OpPtr op = pending_[position];
    pending_.erase(pending_.begin() + static_cast<std::ptrdiff_t>(position));
    op->accepted = true;
    op->accept_cycle = cycle;
    op->order = order_++;
    ++in_flight_;
    if (op->write) {
      wait_b_[op->id].push_back(op);
    } else {
      wait_r_[op->id].push_back(op);
    }
    if (on_accept) on_accept(op);
  };
  if (aw_taken && ar_taken) {
    accept(0);
    accept(0);
  } else if (aw_taken) {
    accept(0);
  } else if (ar_taken) {
    accept(aw_valid_ ? 1 : 0);
  }
  if (aw_taken) aw_valid_ = false;
  if (ar_taken) ar_valid_ = false;

  // write data
  if (w_valid_ && pins.w_ready) {
    ++w_beats_.front().op->beats_sent;
    w_beats_.pop_front();
    w_valid_ = false;
  }

  // write response
  if (pins.b_valid && b_ready_) {
    auto found = wait_b_.find(pins.b_id);
    if (found == wait_b_.end() || found->second.empty()) {
      fail("B with id " + hex(pins.b_id) + " and no write outstanding");
    } else {
      OpPtr op = found->second.front();
      found->second.pop_front();
      if (op->beats_sent != op->len + 1) fail("B for id " + hex(op->id) + " before its last W beat");
      op->bresp = static_cast<Resp>(pins.b_resp);
      op->done = true;
      op->done_cycle = cycle;
      op->first_response_cycle = cycle;
      --in_flight_;
      if (on_done) on_done(op);
    }
  }

  // read data
  if (pins.r_valid && r_ready_) {
    auto found = wait_r_.find(pins.r_id);
    if (found == wait_r_.end() || found->second.empty()) {
      fail("R with id " + hex(pins.r_id) + " and no read outstanding");
    } else {
      OpPtr op = found->second.front();
      if (op->beats_received == 0) op->first_response_cycle = cycle;
      op->rdata.insert(op->rdata.end(), pins.r_data.begin(), pins.r_data.end());
      op->rresp.push_back(static_cast<Resp>(pins.r_resp));
      ++op->beats_received;
      const bool final_beat = op->beats_received == op->len + 1;
      if (pins.r_last != final_beat) {
        fail("RLAST " + std::to_string(pins.r_last) + " on beat " + std::to_string(op->beats_received) +
             " of a " + std::to_string(op->len + 1) + "-beat read, id " + hex(op->id));
      }
      if (final_beat || pins.r_last) {
        found->second.pop_front();
        op->done = true;
        op->done_cycle = cycle;
        --in_flight_;
        if (on_done) on_done(op);
      }
    }
  }
}

// host memory responder

void HostMemory::fail(const std::string& what) {
  if (error_.empty()) error_ = "host " + std::to_string(host_) + " memory: " + what;
}

void HostMemory::reset() {
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  r_queue_.clear();
  beat_in_burst_ = 0;
  write_serial_ = 0;
  aw_ready_ = w_ready_ = ar_ready_ = b_valid_ = r_valid_ = false;
  memory_.clear();
}

bool HostMemory::idle() const {
  return aw_queue_.empty() && w_queue_.empty() && b_queue_.empty() && r_queue_.empty();
}

void HostMemory::drive(AxiResponsePins& pins, uint64_t cycle) {
  aw_ready_ = random_.chance(aw_ready);
  w_ready_ = random_.chance(w_ready) && w_queue_.size() < 64;
  ar_ready_ = random_.chance(ar_ready);

  if (!b_valid_ && !b_queue_.empty() && b_queue_.front().due <= cycle) b_valid_ = true;
  if (!r_valid_ && !r_queue_.empty() && r_queue_.front().due <= cycle) r_valid_ = true;

  pins.aw_ready = aw_ready_;
  pins.w_ready = w_ready_;
  pins.ar_ready = ar_ready_;
  pins.b_valid = b_valid_;
  if (b_valid_) {
    pins.b_id = b_queue_.front().id;
    pins.b_resp = static_cast<uint8_t>(b_queue_.front().resp);
  }
  pins.r_valid = r_valid_;
  if (r_valid_) {
    const PendingR& read = r_queue_.front();
    const uint64_t beat_addr = (read.addr & ~uint64_t{31}) + 32ull * read.sent;
    for (int lane = 0; lane < kHostBeatBytes; ++lane) pins.r_data[lane] = memory_.read(beat_addr + lane);
    pins.r_id = read.id;
    pins.r_resp = static_cast<uint8_t>(read.resp);
    pins.r_last = read.sent + 1 == read.beats;
  }
}

void HostMemory::observe(const AxiRequestPins& pins, uint64_t cycle) {
  if (pins.aw_valid && aw_ready_) {
    LandedWrite write;
    write.host = host_;
    write.serial = write_serial_++;
    write.id = pins.aw_id;
    write.addr = pins.aw_addr;
    write.len = pins.aw_len;
    write.size = pins.aw_size;
    write.aw_cycle = cycle;
    if (pins.aw_burst != 1) fail("AWBURST " + std::to_string(pins.aw_burst) + " is not INCR");
    if (pins.aw_size > 5) fail("AWSIZE " + std::to_string(pins.aw_size) + " wider than the bus");
    aw_queue_.push_back(write);
  }
  if (pins.w_valid && w_ready_) w_queue_.push_back({pins.w_data, pins.w_strb, pins.w_last});

  // pair data with addresses in order
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    LandedWrite& write = aw_queue_.front();
    const WBeat beat = w_queue_.front();
    w_queue_.pop_front();
    const uint64_t bytes_per_beat = uint64_t{1} << write.size;
    const uint64_t beat_addr = (write.addr & ~(bytes_per_beat - 1)) + bytes_per_beat * beat_in_burst_;
    for (int lane = 0; lane < kHostBeatBytes; ++lane) {
      if (!((beat.strb >> lane) & 1)) continue;
      const uint64_t byte_addr = (beat_addr & ~uint64_t{31}) + lane;
      write.bytes.emplace_back(byte_addr, beat.data[lane]);
    }
    const bool final_beat = beat_in_burst_ == write.len;
    if (beat.last != final_beat) {
      fail("WLAST " + std::to_string(beat.last) + " on beat " + std::to_string(beat_in_burst_ + 1) + " of a " +
           std::to_string(write.len + 1) + "-beat write to " + hex(write.addr));
    }
    ++beat_in_burst_;
    if (final_beat || beat.last) {
      write.last_cycle = cycle;
      write.resp = random_.chance(b_error) ? Resp::slverr : Resp::okay;
      if (write.resp == Resp::okay) {
        for (const auto& byte : write.bytes) memory_.write(byte.first, byte.second);
      }
      b_queue_.push_back({cycle + random_.range(b_delay_min, b_delay_max), write.id, write.resp});
      if (on_write) on_write(write);
      aw_queue_.pop_front();
      beat_in_burst_ = 0;
    }
  }

  if (b_valid_ && pins.b_ready) {
    b_queue_.pop_front();
    b_valid_ = false;
  }

  if (pins.ar_valid && ar_ready_) {
    if (pins.ar_burst != 1) fail("ARBURST " + std::to_string(pins.ar_burst) + " is not INCR");
    const Resp resp = random_.chance(r_error) ? Resp::slverr : Resp::okay;
    r_queue_.push_back({cycle + random_.range(r_delay_min, r_delay_max), pins.ar_id, pins.ar_addr,
                        pins.ar_len + 1, 0, resp});
  }
  if (r_valid_ && pins.r_ready) {
    PendingR& read = r_queue_.front();
    ++read.sent;
    if (read.sent == read.beats) r_queue_.pop_front();
    r_valid_ = false;
  }
}

// apb

void ApbMaster::reset() {
  queue_.clear();
  active_.reset();
  access_ = false;
  waited_ = 0;
}

void ApbMaster::drive(ApbPins& pins) {
  if (!active_ && !queue_.empty() && !random_.chance(gap)) {
    active_ = queue_.front();
    queue_.pop_front();
    access_ = false;
    waited_ = 0;
  } else if (active_ && !access_) {
    access_ = true;
  }
  pins.psel = static_cast<bool>(active_);
  pins.penable = active_ && access_;
  if (active_) {
    pins.pwrite = active_->write;
    pins.paddr = active_->addr;
    pins.pwdata = active_->write ? active_->wdata : 0;
    pins.pstrb = active_->write ? active_->strb : 0;
    pins.pprot = 0;
  }
}

ApbOpPtr ApbMaster::observe(bool pready, uint32_t prdata, bool pslverr) {
  if (!active_ || !access_) return nullptr;
  if (!pready) {
    if (++waited_ > max_wait && error.empty()) error = "APB transfer waited over " + std::to_string(max_wait) + " cycles";
    return nullptr;
  }
  ApbOpPtr op = active_;
  op->done = true;
  op->rdata = op->write ? 0 : prdata;
  op->slverr = pslverr;
  active_.reset();
  access_ = false;
  return op;
}

}  // namespace gdv
