#include "gdv_env.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "Vgdv_tb_top.h"
#include "gdv_bits.h"
#include "gdv_logger.h"
#include "verilated.h"
#include "../../include/gdv_drain_regs.h"

namespace gdv {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

void pack(const uint8_t* bytes, int count, uint64_t* words) {
  std::memcpy(words, bytes, static_cast<size_t>(count));
}

}  // namespace

// address plan

uint64_t window_base(int host, int window) { return 0x400000000000ull + (uint64_t(host) << 40) + (uint64_t(window) << 32); }
uint64_t window_xlat(int host, int window) { return (uint64_t(host + 1) << 40) + (uint64_t(window) << 32); }
uint64_t record_address(int host, int group) { return 0x10000000ull + (uint64_t(host) << 20) + (uint64_t(group) << 8); }
uint64_t msix_address(int host, int vector) { return 0xFEE00000ull + (uint64_t(host) << 12) + (uint64_t(vector) << 4); }
uint32_t msix_data(int host, int vector) { return 0xA0000000u | (uint32_t(host) << 8) | uint32_t(vector); }

// power supply and power controller

void PowerSupply::pulse(uint64_t first, uint64_t cycles) {
  if (cycles == 0) {
    glitches_.push_back(first);
    return;
  }
  spans_.emplace_back(first, first + cycles);
}

void PowerSupply::fail(uint64_t first) { spans_.emplace_back(first, ~uint64_t{0}); }

void PowerSupply::restore(uint64_t first) {
  std::vector<std::pair<uint64_t, uint64_t>> kept;
  for (const auto& span : spans_) {
    if (span.first >= first) continue;
    kept.emplace_back(span.first, std::min(span.second, first));
  }
  spans_ = kept;
  glitches_.erase(
      std::remove_if(glitches_.begin(), glitches_.end(), [first](uint64_t cycle) { return cycle >= first; }),
      glitches_.end());
}

bool PowerSupply::failing(uint64_t cycle) const {
  for (const auto& span : spans_) {
    if (cycle >= span.first && cycle < span.second) return true;
  }
  return false;
}

bool PowerSupply::glitch(uint64_t cycle) const {
  return std::find(glitches_.begin(), glitches_.end(), cycle) != glitches_.end();
}

void PowerController::reset() {
  done = ok = false;
  drains = 0;
  done_cycle = 0;
  ok_at_done = false;
  done_fall = 0;
}

void PowerController::observe(bool done_level, bool ok_level, uint64_t cycle) {
  if (ok_level && !done_level && error_.empty())
    error_ = "power controller: drain_ok high without drain_done at cycle " + std::to_string(cycle);
  if (done && done_level && ok_level != ok && error_.empty())
    error_ = "power controller: drain_ok changed while drain_done was high at cycle " + std::to_string(cycle);
  if (done_level && !done) {
    ++drains;
    done_cycle = cycle;
    ok_at_done = ok_level;
  }
  if (!done_level && done) done_fall = cycle;
  done = done_level;
  ok = ok_level;
}

// monitors

void ChannelRule::check(bool valid, bool ready, const uint64_t* payload, int words, uint64_t cycle,
                        const std::string& name, std::string& error) {
  if (waiting_) {
    if (!valid) {
      if (error.empty()) error = name + ": VALID dropped without READY at cycle " + std::to_string(cycle);
    } else if (std::memcmp(held_.data(), payload, sizeof(uint64_t) * words) != 0) {
      if (error.empty()) error = name + ": payload changed while VALID waited for READY at cycle " + std::to_string(cycle);
    }
  }
  waiting_ = valid && !ready;
  if (waiting_) std::memcpy(held_.data(), payload, sizeof(uint64_t) * words);
}

// bridge memory port monitor

void BridgeMemoryMonitor::reset() {
  aw_queue_.clear();
  b_wait_.clear();
  w_queue_.clear();
  serial_ = 0;
  read_serial_ = 0;
}

bool BridgeMemoryMonitor::idle() const { return aw_queue_.empty() && w_queue_.empty() && writes_waiting_for_b() == 0; }

size_t BridgeMemoryMonitor::writes_waiting_for_b() const {
  size_t count = 0;
  for (const auto& entry : b_wait_) count += entry.second.size();
  return count;
}

void BridgeMemoryMonitor::observe(const MemRequestPins& request, const MemResponsePins& response, uint64_t cycle) {
  if (request.aw_valid && response.aw_ready) {
    MemWrite write;
    write.serial = serial_++;
    write.id = request.aw_id;
    write.addr = request.aw_addr;
    write.len = request.aw_len;
    write.persistent = request.aw_user;
    write.aw_cycle = cycle;
    aw_queue_.push_back(write);
    b_wait_[write.id].push_back(write);
  }
  if (request.w_valid && response.w_ready) {
    MemWEvent beat;
    beat.cycle = cycle;
    beat.data = request.w_data;
    beat.strb = request.w_strb;
    beat.last = request.w_last;
    w_queue_.push_back(beat);
  }
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    MemWrite& write = aw_queue_.front();
    const MemWEvent beat = w_queue_.front();
    w_queue_.pop_front();
    const uint64_t beat_addr = (write.addr & ~uint64_t{63}) + 64ull * write.beats;
    for (int lane = 0; lane < kMemBeatBytes; ++lane) {
      if ((beat.strb >> lane) & 1) write.bytes.emplace_back(beat_addr + lane, beat.data[lane]);
    }
    ++write.beats;
    if (!beat.last) continue;
    write.last_cycle = cycle;
    for (MemWrite& waiting : b_wait_[write.id]) {
      if (waiting.serial == write.serial) {
        waiting = write;
        break;
      }
    }
    const MemWrite done = write;
    aw_queue_.pop_front();
    if (on_write) on_write(done);
  }
  if (response.b_valid && request.b_ready) {
    std::deque<MemWrite>& queue = b_wait_[response.b_id];
    if (queue.empty() || queue.front().last_cycle == 0) {
      if (error_.empty())
        error_ = "bridge memory port: B for ID " + hex(response.b_id) + " at cycle " + std::to_string(cycle) +
                 " with no write of that ID complete";
    } else {
      MemWrite write = queue.front();
      queue.pop_front();
      write.b_cycle = cycle;
      write.resp = static_cast<Resp>(response.b_resp);
      if (on_b) on_b(write);
    }
  }
  if (request.ar_valid && response.ar_ready) {
    MemRead read;
    read.serial = read_serial_++;
    read.id = request.ar_id;
    read.addr = request.ar_addr;
    read.len = request.ar_len;
    read.ar_cycle = cycle;
    if (on_read) on_read(read);
  }
}

// environment

Env::Env(uint64_t seed, int argc, char** argv) : random(seed ^ 0x5EEDull) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  for (int index = 1; index < argc; ++index) {
    if (std::strcmp(argv[index], "+assert_off") == 0) context_->assertOn(false);
  }
  top_ = std::make_unique<Vgdv_tb_top>(context_.get(), "top");
  for (int index = 0; index < kHosts; ++index) {
    host[index] = std::make_unique<AxiMaster>("host " + std::to_string(index), seed * 16 + index);
    host_memory[index] = std::make_unique<HostMemory>(index, seed * 16 + 4 + index);
    host[index]->on_accept = [this, index](const OpPtr& op) { scoreboard.host_accept(index, op); };
    host[index]->on_done = [this, index](const OpPtr& op) {
      last_progress_ = cycle_;
      scoreboard.host_done(index, op);
    };
    host_memory[index]->on_write = [this](const LandedWrite& write) { scoreboard.host_memory_write(write); };
  }
  fabric = std::make_unique<Fabric>(seed * 16 + 8);
  fabric->on_write = [this](const MemWrite& write) {
    if (on_mem_write) on_mem_write(write);
  };

  // the scoreboard checks what the bridge sent and the B that it got, which with mirroring on can differ from
  // the fabric's
  bridge_memory.on_write = [this](const MemWrite& write) { scoreboard.mem_write(write); };
  bridge_memory.on_b = [this](const MemWrite& write) { scoreboard.mem_b(write); };
  bridge_memory.on_read = [this](const MemRead& read) { scoreboard.mem_read(read); };
  link = std::make_unique<LinkController>(seed * 16 + 12);
  mirror_apb = std::make_unique<ApbMaster>(seed * 16 + 13);
  firmware_apb = std::make_unique<ApbMaster>(seed * 16 + 9);
  firmware = std::make_unique<AxiMaster>("firmware", seed * 16 + 10);
  drain_apb = std::make_unique<ApbMaster>(seed * 16 + 11);
  drain_apb->error.clear();
  fabric->log.on_write = [this](const MemWrite& write) { drain.log_writes.push_back(write); };
  fabric->log.on_b = [this](const MemWrite& write) { drain.log_responses.push_back(write); };
  fabric->on_snapshot = [this](const PersistImage& image, uint64_t cycle) {
    scoreboard.drain_snapshot(image, cycle);
    link->take_snapshot();
    SnapshotEvent event;
    event.cycle = cycle;
    event.image = &image;
    event.partner = &link->image();
    for (Observer* observer : observers_) observer->on_snapshot(event);
  };
  bool use_model = true;
  for (int index = 1; index < argc; ++index) {
    if (std::strcmp(argv[index], "+no_model") == 0) use_model = false;
  }
#ifndef GDV_NO_MODEL
  if (use_model) {
    model_ = make_reference_model();
    observers_.push_back(model_.get());
    bridge_observers_.push_back(model_.get());
    models_.push_back(model_.get());
  }
#endif
  for (int index = 1; index < argc; ++index) {
    if (std::strcmp(argv[index], "+trace_ports") == 0) {
      logger_ = std::make_unique<Logger>();
      observers_.push_back(logger_.get());
      full_observers_.push_back(logger_.get());
    }
  }
  link_up_.fill(true);
  link_seen_.fill(true);
  link_sampled_.fill(true);

  // power up with rst_n high for a few clocks and assertions off, before start() drops it. The flops start
  // from random values, and a synchronizer that powers up low would see no falling edge, which would leave the
  // other flops unreset until the first clock edge.
  reset_low_ = false;
  const bool assertions = context_->assertOn();
  context_->assertOn(false);
  top_->rst_n = 1;
  top_->pwr_fail_n = 1;
  for (int edge = 0; edge < 8; ++edge) {
    top_->clk = edge & 1;
    top_->eval();
    context_->timeInc(1);
  }
  context_->assertOn(assertions);
}

Env::~Env() { top_->final(); }

std::string Env::error() const {
  if (!error_.empty()) return error_;
  if (!scoreboard.error().empty()) return scoreboard.error();
  for (int index = 0; index < kHosts; ++index) {
    if (!host[index]->error().empty()) return host[index]->error();
    if (!host_memory[index]->error().empty()) return host_memory[index]->error();
  }
  if (!fabric->error().empty()) return fabric->error();
  if (!firmware->error().empty()) return firmware->error();
  if (!firmware_apb->error.empty()) return firmware_apb->error;
  if (!drain_apb->error.empty()) return "drain APB: " + drain_apb->error;
  if (!power_controller.error().empty()) return power_controller.error();
  if (!bridge_memory.error().empty()) return bridge_memory.error();
  if (!link->error().empty()) return link->error();
  if (!mirror_apb->error.empty()) return "mirror APB: " + mirror_apb->error;
  for (const Observer* model : models_) {
    const std::string model_error = model->first_error();
    if (!model_error.empty()) return "model: " + model_error;
  }
  return {};
}

void Env::attach_model(Observer* model) {
  observers_.push_back(model);
  full_observers_.push_back(model);
  models_.push_back(model);
}

void Env::assert_reset() {
  reset_low_ = true;
  reset_event_pending_ = true;
  for (int index = 0; index < kHosts; ++index) {
    host[index]->reset();
    host_memory[index]->reset();
    host_in_serial_[index].fill(0);
    host_out_serial_[index].fill(0);
    for (ChannelRule& rule : host_in_rules_[index]) rule.reset();
    for (ChannelRule& rule : host_out_rules_[index]) rule.reset();
  }
  fabric->reset();
  firmware_apb->reset();
  firmware->reset();
  drain_apb->reset();
  link->reset();
  mirror_apb->reset();
  bridge_memory.reset();
  bridge_serial_.fill(0);
  link_serial_.fill(0);
  for (ChannelRule& rule : bridge_rules_) rule.reset();
  for (ChannelRule& rule : link_rules_) rule.reset();
  mirror_apb_rule_.reset();
  mem_serial_.fill(0);
  fw_serial_.fill(0);
  log_serial_.fill(0);
  for (ChannelRule& rule : mem_rules_) rule.reset();
  for (ChannelRule& rule : fw_rules_) rule.reset();
  for (ChannelRule& rule : log_rules_) rule.reset();
  power_controller.reset();
  drain.clear();
  log_offer_waiting_ = false;
  request_before_ = request_two_before_ = ack_before_ = false;
  scoreboard.reset();
}

void Env::release_reset() {
  reset_low_ = false;
  cycles_since_reset_ = 0;
  last_progress_ = cycle_;
  last_link_b_ = cycle_;
  reset_event_pending_ = true;
}

void Env::start(uint64_t reset_cycles) {
  assert_reset();
  run(reset_cycles);
  release_reset();
  run(4);
}

void Env::set_link(int index, bool up) { link_up_[index] = up; }

void Env::drive_inputs() {
  Vgdv_tb_top& top = *top_;
  top.rst_n = !reset_low_;
  uint8_t host_links = 0;
  for (int index = 0; index < kHosts; ++index) host_links |= uint8_t(link_up_[index]) << index;
  top.host_link_up = host_links;

  for (int h = 0; h < kHosts; ++h) {
    const AxiRequestPins& in = host_in_request_[h];
    set_bits(top.hin_awvalid, h, 1, in.aw_valid);
    set_bits(top.hin_awid, 8 * h, 8, in.aw_id);
    set_bits(top.hin_awaddr, 64 * h, 64, in.aw_addr);
    set_bits(top.hin_awlen, 8 * h, 8, in.aw_len);
    set_bits(top.hin_awsize, 3 * h, 3, in.aw_size);
    set_bits(top.hin_awburst, 2 * h, 2, in.aw_burst);
    set_bits(top.hin_awuser, 3 * h, 3, in.aw_user);
    set_bits(top.hin_wvalid, h, 1, in.w_valid);
    set_bytes(top.hin_wdata, 32 * h, 32, in.w_data.data());
    set_bits(top.hin_wstrb, 32 * h, 32, in.w_strb);
    set_bits(top.hin_wlast, h, 1, in.w_last);
    set_bits(top.hin_bready, h, 1, in.b_ready);
    set_bits(top.hin_arvalid, h, 1, in.ar_valid);
    set_bits(top.hin_arid, 8 * h, 8, in.ar_id);
    set_bits(top.hin_araddr, 64 * h, 64, in.ar_addr);
    set_bits(top.hin_arlen, 8 * h, 8, in.ar_len);
    set_bits(top.hin_arsize, 3 * h, 3, in.ar_size);
    set_bits(top.hin_arburst, 2 * h, 2, in.ar_burst);
    set_bits(top.hin_aruser, 3 * h, 3, in.ar_user);
    set_bits(top.hin_rready, h, 1, in.r_ready);

    const AxiResponsePins& out = host_out_response_[h];
    set_bits(top.hout_awready, h, 1, out.aw_ready);
    set_bits(top.hout_wready, h, 1, out.w_ready);
    set_bits(top.hout_bvalid, h, 1, out.b_valid);
    set_bits(top.hout_bid, 9 * h, 9, out.b_id);
    set_bits(top.hout_bresp, 2 * h, 2, out.b_resp);
    set_bits(top.hout_arready, h, 1, out.ar_ready);
    set_bits(top.hout_rvalid, h, 1, out.r_valid);
    set_bits(top.hout_rid, 9 * h, 9, out.r_id);
    set_bytes(top.hout_rdata, 32 * h, 32, out.r_data.data());
    set_bits(top.hout_rresp, 2 * h, 2, out.r_resp);
    set_bits(top.hout_rlast, h, 1, out.r_last);
  }

  const MemResponsePins& mem = mem_response_;
  top.mem_awready = mem.aw_ready;
  top.mem_wready = mem.w_ready;
  top.mem_bvalid = mem.b_valid;
  top.mem_bid = mem.b_id;
  top.mem_bresp = mem.b_resp;
  top.mem_arready = mem.ar_ready;
  top.mem_rvalid = mem.r_valid;
  top.mem_rid = mem.r_id;
  set_bytes(top.mem_rdata, 0, 64, mem.r_data.data());
  top.mem_rresp = mem.r_resp;
  top.mem_rlast = mem.r_last;

  const AxiRequestPins& fw = fw_request_;
  top.fw_awvalid = fw.aw_valid;
  top.fw_awid = fw.aw_id;
  top.fw_awaddr = fw.aw_addr;
  top.fw_awlen = fw.aw_len;
  top.fw_awsize = fw.aw_size;
  top.fw_awburst = fw.aw_burst;
  top.fw_wvalid = fw.w_valid;
  set_bytes(top.fw_wdata, 0, 32, fw.w_data.data());
  top.fw_wstrb = fw.w_strb;
  top.fw_wlast = fw.w_last;
  top.fw_bready = fw.b_ready;
  top.fw_arvalid = fw.ar_valid;
  top.fw_arid = fw.ar_id;
  top.fw_araddr = fw.ar_addr;
  top.fw_arlen = fw.ar_len;
  top.fw_arsize = fw.ar_size;
  top.fw_arburst = fw.ar_burst;
  top.fw_rready = fw.r_ready;

  top.apb_psel = apb_pins_.psel;
  top.apb_penable = apb_pins_.penable;
  top.apb_pwrite = apb_pins_.pwrite;
  top.apb_paddr = apb_pins_.paddr;
  top.apb_pwdata = apb_pins_.pwdata;
  top.apb_pstrb = apb_pins_.pstrb;
  top.apb_pprot = apb_pins_.pprot;

  top.drain_apb_psel = drain_apb_pins_.psel;
  top.drain_apb_penable = drain_apb_pins_.penable;
  top.drain_apb_pwrite = drain_apb_pins_.pwrite;
  top.drain_apb_paddr = static_cast<uint8_t>(drain_apb_pins_.paddr);
  top.drain_apb_pwdata = drain_apb_pins_.pwdata;
  top.drain_apb_pstrb = drain_apb_pins_.pstrb;
  top.drain_apb_pprot = drain_apb_pins_.pprot;

  top.log_awready = log_response_.aw_ready;
  top.log_wready = log_response_.w_ready;
  top.log_bvalid = log_response_.b_valid;
  top.log_bid = log_response_.b_id;
  top.log_bresp = log_response_.b_resp;

  top.link_awready = link_response_.aw_ready;
  top.link_wready = link_response_.w_ready;
  top.link_bvalid = link_response_.b_valid;
  top.link_bid = link_response_.b_id;
  top.link_bresp = link_response_.b_resp;
  top.mirror_link_up = link->link_up();
  top.mirror_apb_psel = mirror_apb_pins_.psel;
  top.mirror_apb_penable = mirror_apb_pins_.penable;
  top.mirror_apb_pwrite = mirror_apb_pins_.pwrite;
  top.mirror_apb_paddr = static_cast<uint8_t>(mirror_apb_pins_.paddr);
  top.mirror_apb_pwdata = mirror_apb_pins_.pwdata;
  top.mirror_apb_pstrb = mirror_apb_pins_.pstrb;
  top.mirror_apb_pprot = mirror_apb_pins_.pprot;
}

void Env::sample_outputs() {
  const Vgdv_tb_top& top = *top_;
  for (int h = 0; h < kHosts; ++h) {
    AxiResponsePins& in = host_in_response_[h];
    in.aw_ready = get_bits(top.hin_awready, h, 1);
    in.w_ready = get_bits(top.hin_wready, h, 1);
    in.b_valid = get_bits(top.hin_bvalid, h, 1);
    in.b_id = static_cast<uint32_t>(get_bits(top.hin_bid, 8 * h, 8));
    in.b_resp = static_cast<uint8_t>(get_bits(top.hin_bresp, 2 * h, 2));
    in.ar_ready = get_bits(top.hin_arready, h, 1);
    in.r_valid = get_bits(top.hin_rvalid, h, 1);
    in.r_id = static_cast<uint32_t>(get_bits(top.hin_rid, 8 * h, 8));
    get_bytes(top.hin_rdata, 32 * h, 32, in.r_data.data());
    in.r_resp = static_cast<uint8_t>(get_bits(top.hin_rresp, 2 * h, 2));
    in.r_last = get_bits(top.hin_rlast, h, 1);

    AxiRequestPins& out = host_out_request_[h];
    out.aw_valid = get_bits(top.hout_awvalid, h, 1);
    out.aw_id = static_cast<uint32_t>(get_bits(top.hout_awid, 9 * h, 9));
    out.aw_addr = get_bits(top.hout_awaddr, 64 * h, 64);
    out.aw_len = static_cast<uint8_t>(get_bits(top.hout_awlen, 8 * h, 8));
    out.aw_size = static_cast<uint8_t>(get_bits(top.hout_awsize, 3 * h, 3));
    out.aw_burst = static_cast<uint8_t>(get_bits(top.hout_awburst, 2 * h, 2));
    out.aw_user = 0;
    out.w_valid = get_bits(top.hout_wvalid, h, 1);
    get_bytes(top.hout_wdata, 32 * h, 32, out.w_data.data());
    out.w_strb = static_cast<uint32_t>(get_bits(top.hout_wstrb, 32 * h, 32));
    out.w_last = get_bits(top.hout_wlast, h, 1);
    out.b_ready = get_bits(top.hout_bready, h, 1);
    out.ar_valid = get_bits(top.hout_arvalid, h, 1);
    out.ar_id = static_cast<uint32_t>(get_bits(top.hout_arid, 9 * h, 9));
    out.ar_addr = get_bits(top.hout_araddr, 64 * h, 64);
    out.ar_len = static_cast<uint8_t>(get_bits(top.hout_arlen, 8 * h, 8));
    out.ar_size = static_cast<uint8_t>(get_bits(top.hout_arsize, 3 * h, 3));
    out.ar_burst = static_cast<uint8_t>(get_bits(top.hout_arburst, 2 * h, 2));
    out.ar_user = 0;
    out.r_ready = get_bits(top.hout_rready, h, 1);
  }

  MemRequestPins& mem = mem_request_;
  mem.aw_valid = top.mem_awvalid;
  mem.aw_id = top.mem_awid;
  mem.aw_addr = top.mem_awaddr;
  mem.aw_len = top.mem_awlen;
  mem.aw_size = top.mem_awsize;
  mem.aw_burst = top.mem_awburst;
  mem.aw_user = top.mem_awuser;
  mem.w_valid = top.mem_wvalid;
  get_bytes(top.mem_wdata, 0, 64, mem.w_data.data());
  mem.w_strb = top.mem_wstrb;
  mem.w_last = top.mem_wlast;
  mem.b_ready = top.mem_bready;
  mem.ar_valid = top.mem_arvalid;
  mem.ar_id = top.mem_arid;
  mem.ar_addr = top.mem_araddr;
  mem.ar_len = top.mem_arlen;
  mem.ar_size = top.mem_arsize;
  mem.ar_burst = top.mem_arburst;
  mem.r_ready = top.mem_rready;

  AxiResponsePins& fw = fw_response_;
  fw.aw_ready = top.fw_awready;
  fw.w_ready = top.fw_wready;
  fw.b_valid = top.fw_bvalid;
  fw.b_id = top.fw_bid;
  fw.b_resp = top.fw_bresp;
  fw.ar_ready = top.fw_arready;
  fw.r_valid = top.fw_rvalid;
  fw.r_id = top.fw_rid;
  get_bytes(top.fw_rdata, 0, 32, fw.r_data.data());
  fw.r_resp = top.fw_rresp;
  fw.r_last = top.fw_rlast;

  apb_pready_ = top.apb_pready;
  apb_prdata_ = top.apb_prdata;
  apb_pslverr_ = top.apb_pslverr;

  drain_apb_pready_ = top.drain_apb_pready;
  drain_apb_prdata_ = top.drain_apb_prdata;
  drain_apb_pslverr_ = top.drain_apb_pslverr;
  MemRequestPins& log = log_request_;
  log.aw_valid = top.log_awvalid;
  log.aw_id = top.log_awid;
  log.aw_addr = top.log_awaddr;
  log.aw_len = top.log_awlen;
  log.aw_size = top.log_awsize;
  log.aw_burst = top.log_awburst;
  log.aw_user = top.log_awuser;
  log.w_valid = top.log_wvalid;
  get_bytes(top.log_wdata, 0, 64, log.w_data.data());
  log.w_strb = top.log_wstrb;
  log.w_last = top.log_wlast;
  log.b_ready = top.log_bready;
  drain_request_ = top.drain_bridge_quiesce_req;
  drain_ack_ = top.bridge_drain_quiesce_ack;
  drain_done_ = top.drain_done;
  drain_ok_ = top.drain_ok;
  drain_irq_ = top.drain_irq;

  MemRequestPins& bridge = bridge_request_;
  bridge.aw_valid = top.bmem_awvalid;
  bridge.aw_id = top.bmem_awid;
  bridge.aw_addr = top.bmem_awaddr;
  bridge.aw_len = top.bmem_awlen;
  bridge.aw_size = top.bmem_awsize;
  bridge.aw_burst = top.bmem_awburst;
  bridge.aw_user = top.bmem_awuser;
  bridge.w_valid = top.bmem_wvalid;
  get_bytes(top.bmem_wdata, 0, 64, bridge.w_data.data());
  bridge.w_strb = top.bmem_wstrb;
  bridge.w_last = top.bmem_wlast;
  bridge.b_ready = top.bmem_bready;
  bridge.ar_valid = top.bmem_arvalid;
  bridge.ar_id = top.bmem_arid;
  bridge.ar_addr = top.bmem_araddr;
  bridge.ar_len = top.bmem_arlen;
  bridge.ar_size = top.bmem_arsize;
  bridge.ar_burst = top.bmem_arburst;
  bridge.r_ready = top.bmem_rready;
  MemResponsePins& engine = bridge_response_;
  engine.aw_ready = top.bmem_awready;
  engine.w_ready = top.bmem_wready;
  engine.b_valid = top.bmem_bvalid;
  engine.b_id = top.bmem_bid;
  engine.b_resp = top.bmem_bresp;
  engine.ar_ready = top.bmem_arready;
  engine.r_valid = top.bmem_rvalid;
  engine.r_id = top.bmem_rid;
  get_bytes(top.bmem_rdata, 0, 64, engine.r_data.data());
  engine.r_resp = top.bmem_rresp;
  engine.r_last = top.bmem_rlast;

  MemRequestPins& link_pins = link_request_;
  link_pins.aw_valid = top.link_awvalid;
  link_pins.aw_id = top.link_awid;
  link_pins.aw_addr = top.link_awaddr;
  link_pins.aw_len = top.link_awlen;
  link_pins.aw_size = top.link_awsize;
  link_pins.aw_burst = top.link_awburst;
  link_pins.aw_user = top.link_awuser;
  link_pins.w_valid = top.link_wvalid;
  get_bytes(top.link_wdata, 0, 64, link_pins.w_data.data());
  link_pins.w_strb = top.link_wstrb;
  link_pins.w_last = top.link_wlast;
  link_pins.b_ready = top.link_bready;
  mirror_link_up_ = top.mirror_link_up;
  mirror_apb_pready_ = top.mirror_apb_pready;
  mirror_apb_prdata_ = top.mirror_apb_prdata;
  mirror_apb_pslverr_ = top.mirror_apb_pslverr;
  mirror_irq_ = top.mirror_irq;
}

void Env::check_rules() {
  uint64_t words[12];
  std::string& error = error_;

  if (reset_low_) {
    for (int h = 0; h < kHosts; ++h) {
      const AxiResponsePins& in = host_in_response_[h];
      const AxiRequestPins& out = host_out_request_[h];
      const char* names[] = {"hin_awready", "hin_wready", "hin_bvalid", "hin_arready", "hin_rvalid", "hout_awvalid",
                             "hout_wvalid", "hout_bready", "hout_arvalid", "hout_rready"};
      const bool levels[] = {in.aw_ready, in.w_ready, in.b_valid, in.ar_ready, in.r_valid,
                             out.aw_valid, out.w_valid, out.b_ready, out.ar_valid, out.r_ready};
      for (int signal = 0; signal < 10; ++signal) {
        if (levels[signal])
          fail(std::string(names[signal]) + "[" + std::to_string(h) + "] high during reset at cycle " +
               std::to_string(cycle_));
      }
    }
    if (mem_request_.aw_valid || mem_request_.w_valid || mem_request_.ar_valid || mem_request_.b_ready ||
        mem_request_.r_ready)
      fail("memory port drives VALID or READY during reset at cycle " + std::to_string(cycle_));
    if (fw_response_.aw_ready || fw_response_.w_ready || fw_response_.b_valid || fw_response_.ar_ready ||
        fw_response_.r_valid)
      fail("firmware port drives VALID or READY during reset at cycle " + std::to_string(cycle_));
    if (apb_pready_) fail("APB PREADY during reset at cycle " + std::to_string(cycle_));
    check_drain_rules();
    check_mirror_rules();
    return;
  }

  for (int h = 0; h < kHosts; ++h) {
    const std::string in_name = "host " + std::to_string(h) + " slave ";
    const std::string out_name = "host " + std::to_string(h) + " master ";
    const AxiResponsePins& in = host_in_response_[h];
    const AxiRequestPins& in_request = host_in_request_[h];
    words[0] = in.b_id;
    words[1] = in.b_resp;
    host_in_rules_[h][2].check(in.b_valid, in_request.b_ready, words, 2, cycle_, in_name + "B", error);
    words[0] = in.r_id;
    words[1] = in.r_resp | (uint64_t(in.r_last) << 8);
    pack(in.r_data.data(), 32, words + 2);
    host_in_rules_[h][4].check(in.r_valid, in_request.r_ready, words, 6, cycle_, in_name + "R", error);

    const AxiRequestPins& out = host_out_request_[h];
    const AxiResponsePins& out_response = host_out_response_[h];
    words[0] = out.aw_id;
    words[1] = out.aw_addr;
    words[2] = out.aw_len | (uint64_t(out.aw_size) << 8) | (uint64_t(out.aw_burst) << 16);
    host_out_rules_[h][0].check(out.aw_valid, out_response.aw_ready, words, 3, cycle_, out_name + "AW", error);
    pack(out.w_data.data(), 32, words);
    words[4] = out.w_strb | (uint64_t(out.w_last) << 32);
    host_out_rules_[h][1].check(out.w_valid, out_response.w_ready, words, 5, cycle_, out_name + "W", error);
    words[0] = out.ar_id;
    words[1] = out.ar_addr;
    words[2] = out.ar_len | (uint64_t(out.ar_size) << 8) | (uint64_t(out.ar_burst) << 16);
    host_out_rules_[h][3].check(out.ar_valid, out_response.ar_ready, words, 3, cycle_, out_name + "AR", error);
  }

  words[0] = mem_request_.aw_id;
  words[1] = mem_request_.aw_addr;
  words[2] = mem_request_.aw_len | (uint64_t(mem_request_.aw_size) << 8) | (uint64_t(mem_request_.aw_burst) << 16) |
             (uint64_t(mem_request_.aw_user) << 24);
  mem_rules_[0].check(mem_request_.aw_valid, mem_response_.aw_ready, words, 3, cycle_, "memory AW", error);
  pack(mem_request_.w_data.data(), 64, words);
  words[8] = mem_request_.w_strb;
  words[9] = mem_request_.w_last;
  mem_rules_[1].check(mem_request_.w_valid, mem_response_.w_ready, words, 10, cycle_, "memory W", error);
  words[0] = mem_request_.ar_id;
  words[1] = mem_request_.ar_addr;
  words[2] = mem_request_.ar_len | (uint64_t(mem_request_.ar_size) << 8) | (uint64_t(mem_request_.ar_burst) << 16);
  mem_rules_[3].check(mem_request_.ar_valid, mem_response_.ar_ready, words, 3, cycle_, "memory AR", error);

  words[0] = fw_response_.b_id;
  words[1] = fw_response_.b_resp;
  fw_rules_[2].check(fw_response_.b_valid, fw_request_.b_ready, words, 2, cycle_, "firmware B", error);
  words[0] = fw_response_.r_id;
  words[1] = fw_response_.r_resp | (uint64_t(fw_response_.r_last) << 8);
  pack(fw_response_.r_data.data(), 32, words + 2);
  fw_rules_[4].check(fw_response_.r_valid, fw_request_.r_ready, words, 6, cycle_, "firmware R", error);
  check_drain_rules();
  check_mirror_rules();
}

void Env::check_mirror_rules() {
  const std::string when = " at cycle " + std::to_string(cycle_);
  if (reset_low_) {
    const MemResponsePins& engine = bridge_response_;
    if (engine.aw_ready || engine.w_ready || engine.b_valid || engine.ar_ready || engine.r_valid)
      fail("mirroring engine drives READY or VALID to the bridge during reset" + when);
    if (link_request_.aw_valid || link_request_.w_valid || link_request_.b_ready)
      fail("link port drives VALID or READY during reset" + when);
    if (mirror_apb_pready_) fail("mirror APB PREADY during reset" + when);
    if (mirror_irq_) fail("mirror_irq high during reset" + when);
    return;
  }

  uint64_t words[12];
  const MemRequestPins& bridge = bridge_request_;
  const MemResponsePins& engine = bridge_response_;
  words[0] = bridge.aw_id;
  words[1] = bridge.aw_addr;
  words[2] = bridge.aw_len | (uint64_t(bridge.aw_size) << 8) | (uint64_t(bridge.aw_burst) << 16) |
             (uint64_t(bridge.aw_user) << 24);
  bridge_rules_[0].check(bridge.aw_valid, engine.aw_ready, words, 3, cycle_, "bridge memory AW", error_);
  pack(bridge.w_data.data(), 64, words);
  words[8] = bridge.w_strb;
  words[9] = bridge.w_last;
  bridge_rules_[1].check(bridge.w_valid, engine.w_ready, words, 10, cycle_, "bridge memory W", error_);
  words[0] = engine.b_id;
  words[1] = engine.b_resp;
  bridge_rules_[2].check(engine.b_valid, bridge.b_ready, words, 2, cycle_, "bridge memory B", error_);
  words[0] = bridge.ar_id;
  words[1] = bridge.ar_addr;
  words[2] = bridge.ar_len | (uint64_t(bridge.ar_size) << 8) | (uint64_t(bridge.ar_burst) << 16);
  bridge_rules_[3].check(bridge.ar_valid, engine.ar_ready, words, 3, cycle_, "bridge memory AR", error_);
  words[0] = engine.r_id;
  words[1] = engine.r_resp | (uint64_t(engine.r_last) << 8);
  pack(engine.r_data.data(), 64, words + 2);
  bridge_rules_[4].check(engine.r_valid, bridge.r_ready, words, 10, cycle_, "bridge memory R", error_);

  const MemRequestPins& link_pins = link_request_;
  words[0] = link_pins.aw_id;
  words[1] = link_pins.aw_addr;
  words[2] = link_pins.aw_len | (uint64_t(link_pins.aw_size) << 8) | (uint64_t(link_pins.aw_burst) << 16) |
             (uint64_t(link_pins.aw_user) << 24);
  link_rules_[0].check(link_pins.aw_valid, link_response_.aw_ready, words, 3, cycle_, "link AW", error_);
  pack(link_pins.w_data.data(), 64, words);
  words[8] = link_pins.w_strb;
  words[9] = link_pins.w_last;
  link_rules_[1].check(link_pins.w_valid, link_response_.w_ready, words, 10, cycle_, "link W", error_);
  words[0] = link_response_.b_id;
  words[1] = link_response_.b_resp;
  link_rules_[2].check(link_response_.b_valid, link_pins.b_ready, words, 2, cycle_, "link B", error_);

  const ApbPins& apb_pins = mirror_apb_pins_;
  words[0] = apb_pins.paddr | (uint64_t(apb_pins.pwrite) << 16) | (uint64_t(apb_pins.pstrb) << 24) |
             (uint64_t(apb_pins.pprot) << 32);
  words[1] = apb_pins.pwdata;
  mirror_apb_rule_.check(apb_pins.psel, apb_pins.penable && mirror_apb_pready_, words, 2, cycle_, "mirror APB",
                         error_);

  // the engine synchronizes the release over two edges and raises BREADY from a flop after it
  if (cycles_since_reset_ > 8 && !link_pins.b_ready) fail("link BREADY low out of reset" + when);
}

void Env::check_drain_rules() {
  const std::string when = " at cycle " + std::to_string(cycle_);
  if (reset_low_) {
    if (drain_request_) fail("quiesce request high during reset" + when);
    if (drain_ack_) fail("quiesce acknowledge high during reset" + when);
    if (log_request_.aw_valid || log_request_.w_valid || log_request_.b_ready)
      fail("log port drives VALID or READY during reset" + when);
    if (drain_apb_pready_) fail("drain APB PREADY during reset" + when);
    if (drain_done_ || drain_ok_ || drain_irq_) fail("drain_done, drain_ok or drain_irq high during reset" + when);
    return;
  }

  uint64_t words[12];
  words[0] = log_request_.aw_id;
  words[1] = log_request_.aw_addr;
  words[2] = log_request_.aw_len | (uint64_t(log_request_.aw_size) << 8) | (uint64_t(log_request_.aw_burst) << 16) |
             (uint64_t(log_request_.aw_user) << 24);
  log_rules_[0].check(log_request_.aw_valid, log_response_.aw_ready, words, 3, cycle_, "log AW", error_);
  pack(log_request_.w_data.data(), 64, words);
  words[8] = log_request_.w_strb;
  words[9] = log_request_.w_last;
  log_rules_[1].check(log_request_.w_valid, log_response_.w_ready, words, 10, cycle_, "log W", error_);

  // the sequencer leaves reset two edges after rst_n rises, and from then on BREADY is high
  if (cycles_since_reset_ > 4 && !log_request_.b_ready) fail("log BREADY low out of reset" + when);

  // the bridge refuses AW and AR while the registered request is high
  if (request_before_) {
    for (int h = 0; h < kHosts; ++h) {
      if (host_in_response_[h].aw_ready || host_in_response_[h].ar_ready)
        fail("host " + std::to_string(h) + " AWREADY or ARREADY high while the registered quiesce request is high" +
             when);
    }
  }

  // the acknowledge needs the request in the two cycles before, and holds while the request holds
  if (drain_ack_ && !(request_before_ && request_two_before_))
    fail("quiesce acknowledge high without the request in the two cycles before" + when);
  if (ack_before_ && request_before_ && drain_request_ && !drain_ack_)
    fail("quiesce acknowledge fell while the request stayed high" + when);
}

void Env::notify() {
  if (observers_.empty()) return;

  if (reset_event_pending_) {
    ResetEvent event;
    event.cycle = cycle_;
    event.asserted = reset_low_;
    for (Observer* observer : observers_) observer->on_reset(event);
    reset_event_pending_ = false;
  }
  if (reset_low_) return;
  for (int h = 0; h < kHosts; ++h) {
    if (link_seen_[h] != link_up_[h]) {
      LinkEvent event;
      event.cycle = cycle_;
      event.host = h;
      event.up = link_up_[h];
      for (Observer* observer : observers_) observer->on_link(event);
      link_seen_[h] = link_up_[h];
    }
  }
  if (logger_ && apb_pins_.psel && apb_pins_.penable && !apb_pready_) {
    std::printf("%8llu apb access %04x waits\n", static_cast<unsigned long long>(cycle_), apb_pins_.paddr);
  }
  if (apb_pins_.psel && apb_pins_.penable && apb_pready_) {
    ApbEvent event;
    event.cycle = cycle_;
    event.addr = apb_pins_.paddr;
    event.write = apb_pins_.pwrite;
    event.wdata = apb_pins_.pwdata;
    event.strb = apb_pins_.pstrb;
    event.prot = apb_pins_.pprot;
    event.rdata = apb_prdata_;
    event.slverr = apb_pslverr_;
    for (Observer* observer : observers_) observer->on_apb(event);
  }

  using AddrCall = void (Observer::*)(const AddrEvent&);
  using WCall = void (Observer::*)(const WideWEvent&);
  using RCall = void (Observer::*)(const WideREvent&);
  using BCall = void (Observer::*)(const BEvent&);
  auto address = [this](AddrCall call, int port_host, uint64_t& serial, uint32_t id, uint64_t addr, uint8_t len,
                        uint8_t size, uint8_t burst, uint8_t user) {
    AddrEvent event;
    event.cycle = cycle_;
    event.host = port_host;
    event.serial = serial++;
    event.id = id;
    event.addr = addr;
    event.len = len;
    event.size = size;
    event.burst = burst;
    event.user = user;
    for (Observer* observer : observers_) (observer->*call)(event);
  };
  auto wide_w = [this](WCall call, int port_host, uint64_t& serial, const std::array<uint8_t, kHostBeatBytes>& data,
                       uint32_t strb, bool last) {
    WideWEvent event;
    event.cycle = cycle_;
    event.host = port_host;
    event.serial = serial++;
    event.data = data;
    event.strb = strb;
    event.last = last;
    for (Observer* observer : observers_) (observer->*call)(event);
  };
  auto wide_r = [this](RCall call, int port_host, uint64_t& serial, uint32_t id,
                       const std::array<uint8_t, kHostBeatBytes>& data, uint8_t resp, bool last) {
    WideREvent event;
    event.cycle = cycle_;
    event.host = port_host;
    event.serial = serial++;
    event.id = id;
    event.data = data;
    event.resp = static_cast<Resp>(resp);
    event.last = last;
    for (Observer* observer : observers_) (observer->*call)(event);
  };
  auto response = [this](BCall call, int port_host, uint64_t& serial, uint32_t id, uint8_t resp) {
    BEvent event;
    event.cycle = cycle_;
    event.host = port_host;
    event.serial = serial++;
    event.id = id;
    event.resp = static_cast<Resp>(resp);
    for (Observer* observer : observers_) (observer->*call)(event);
  };

  // host slave ports
  for (int h = 0; h < kHosts; ++h) {
    const AxiRequestPins& request = host_in_request_[h];
    const AxiResponsePins& reply = host_in_response_[h];
    auto& serial = host_in_serial_[h];
    if (request.aw_valid && reply.aw_ready)
      address(&Observer::on_host_in_aw, h, serial[0], request.aw_id, request.aw_addr, request.aw_len,
              request.aw_size, request.aw_burst, request.aw_user);
    if (request.ar_valid && reply.ar_ready)
      address(&Observer::on_host_in_ar, h, serial[3], request.ar_id, request.ar_addr, request.ar_len,
              request.ar_size, request.ar_burst, request.ar_user);
    if (request.w_valid && reply.w_ready)
      wide_w(&Observer::on_host_in_w, h, serial[1], request.w_data, request.w_strb, request.w_last);
    if (reply.b_valid && request.b_ready)
      response(&Observer::on_host_in_b, h, serial[2], reply.b_id, reply.b_resp);
    if (reply.r_valid && request.r_ready)
      wide_r(&Observer::on_host_in_r, h, serial[4], reply.r_id, reply.r_data, reply.r_resp, reply.r_last);
  }

  // bridge memory port, seen as the memory port by models of the bridge alone
  auto memory_port = [this](const MemRequestPins& request, const MemResponsePins& reply,
                            std::array<uint64_t, 5>& serial, bool bridge_side) {
    auto send = [&](auto full_call, auto bridge_call, const auto& event) {
      for (Observer* observer : full_observers_) (observer->*full_call)(event);
      if (bridge_side) {
        for (Observer* observer : bridge_observers_) (observer->*bridge_call)(event);
      }
    };
    AddrEvent address;
    address.cycle = cycle_;
    if (request.aw_valid && reply.aw_ready) {
      address.serial = serial[0]++;
      address.id = request.aw_id;
      address.addr = request.aw_addr;
      address.len = request.aw_len;
      address.size = request.aw_size;
      address.burst = request.aw_burst;
      address.user = request.aw_user;
      send(bridge_side ? &Observer::on_bmem_aw : &Observer::on_mem_aw, &Observer::on_mem_aw, address);
    }
    if (request.w_valid && reply.w_ready) {
      MemWEvent event;
      event.cycle = cycle_;
      event.serial = serial[1]++;
      event.data = request.w_data;
      event.strb = request.w_strb;
      event.last = request.w_last;
      send(bridge_side ? &Observer::on_bmem_w : &Observer::on_mem_w, &Observer::on_mem_w, event);
    }
    if (reply.b_valid && request.b_ready) {
      BEvent event;
      event.cycle = cycle_;
      event.serial = serial[2]++;
      event.id = reply.b_id;
      event.resp = static_cast<Resp>(reply.b_resp);
      send(bridge_side ? &Observer::on_bmem_b : &Observer::on_mem_b, &Observer::on_mem_b, event);
    }
    if (request.ar_valid && reply.ar_ready) {
      address.serial = serial[3]++;
      address.id = request.ar_id;
      address.addr = request.ar_addr;
      address.len = request.ar_len;
      address.size = request.ar_size;
      address.burst = request.ar_burst;
      address.user = 0;
      send(bridge_side ? &Observer::on_bmem_ar : &Observer::on_mem_ar, &Observer::on_mem_ar, address);
    }
    if (reply.r_valid && request.r_ready) {
      MemREvent event;
      event.cycle = cycle_;
      event.serial = serial[4]++;
      event.id = reply.r_id;
      event.data = reply.r_data;
      event.resp = static_cast<Resp>(reply.r_resp);
      event.last = reply.r_last;
      send(bridge_side ? &Observer::on_bmem_r : &Observer::on_mem_r, &Observer::on_mem_r, event);
    }
  };
  memory_port(bridge_request_, bridge_response_, bridge_serial_, true);

  // memory port, the fabric side of the mirroring engine
  memory_port(mem_request_, mem_response_, mem_serial_, false);

  // host master ports
  for (int h = 0; h < kHosts; ++h) {
    const AxiRequestPins& request = host_out_request_[h];
    const AxiResponsePins& reply = host_out_response_[h];
    auto& serial = host_out_serial_[h];
    if (request.aw_valid && reply.aw_ready)
      address(&Observer::on_host_out_aw, h, serial[0], request.aw_id, request.aw_addr, request.aw_len,
              request.aw_size, request.aw_burst, 0);
    if (request.w_valid && reply.w_ready)
      wide_w(&Observer::on_host_out_w, h, serial[1], request.w_data, request.w_strb, request.w_last);
    if (reply.b_valid && request.b_ready)
      response(&Observer::on_host_out_b, h, serial[2], reply.b_id, reply.b_resp);
    if (request.ar_valid && reply.ar_ready)
      address(&Observer::on_host_out_ar, h, serial[3], request.ar_id, request.ar_addr, request.ar_len,
              request.ar_size, request.ar_burst, 0);
    if (reply.r_valid && request.r_ready)
      wide_r(&Observer::on_host_out_r, h, serial[4], reply.r_id, reply.r_data, reply.r_resp, reply.r_last);
  }

  // firmware port
  const AxiRequestPins& fw_request = fw_request_;
  const AxiResponsePins& fw_reply = fw_response_;
  if (fw_request.aw_valid && fw_reply.aw_ready)
    address(&Observer::on_fw_aw, -1, fw_serial_[0], fw_request.aw_id, fw_request.aw_addr, fw_request.aw_len,
            fw_request.aw_size, fw_request.aw_burst, 0);
  if (fw_request.w_valid && fw_reply.w_ready)
    wide_w(&Observer::on_fw_w, -1, fw_serial_[1], fw_request.w_data, fw_request.w_strb, fw_request.w_last);
  if (fw_reply.b_valid && fw_request.b_ready) response(&Observer::on_fw_b, -1, fw_serial_[2], fw_reply.b_id, fw_reply.b_resp);
  if (fw_request.ar_valid && fw_reply.ar_ready)
    address(&Observer::on_fw_ar, -1, fw_serial_[3], fw_request.ar_id, fw_request.ar_addr, fw_request.ar_len,
            fw_request.ar_size, fw_request.ar_burst, 0);
  if (fw_reply.r_valid && fw_request.r_ready)
    wide_r(&Observer::on_fw_r, -1, fw_serial_[4], fw_reply.r_id, fw_reply.r_data, fw_reply.r_resp, fw_reply.r_last);
}

void Env::agents_observe() {
  // a window enable written in this cycle holds from the next one, where a lookup of a request accepted in this
  // cycle starts, so the scoreboard takes the APB write first
  ApbOpPtr done = firmware_apb->observe(apb_pready_, apb_prdata_, apb_pslverr_);
  if (done) scoreboard.apb_done(*done);
  for (int h = 0; h < kHosts; ++h) {
    host[h]->observe(host_in_response_[h], cycle_);
    host_memory[h]->observe(host_out_request_[h], cycle_);
  }
  if (mem_request_.w_valid && mem_response_.w_ready) ++mem_w_beats;
  if (mem_response_.r_valid && mem_request_.r_ready) ++mem_r_beats;
  fabric->observe(mem_request_, cycle_);
  firmware->observe(fw_response_, cycle_);
  drain_apb->observe(drain_apb_pready_, drain_apb_prdata_, drain_apb_pslverr_);
  fabric->observe_log(log_request_, cycle_);
  power_controller.observe(drain_done_, drain_ok_, cycle_);
  fabric->observe_done(drain_done_, cycle_);

  if (bridge_request_.w_valid && bridge_response_.w_ready) ++bridge_w_beats;
  if (link_request_.w_valid && link_response_.w_ready) ++link_w_beats;
  if (link_response_.b_valid && link_request_.b_ready) last_link_b_ = cycle_;
  bridge_memory.observe(bridge_request_, bridge_response_, cycle_);
  link->observe(link_request_, cycle_);
  mirror_apb->observe(mirror_apb_pready_, mirror_apb_prdata_, mirror_apb_pslverr_);
}

void Env::notify_drain() {
  if (reset_low_) return;

  // trace for the tests, and the scoreboard's view of the quiesce and the log
  const bool request_changed = drain_request_ != request_before_;
  const bool ack_changed = drain_ack_ != ack_before_;
  if (request_changed) {
    if (drain_request_) {
      ++drain.requests;
      drain.request_rise = cycle_;
      drain.ack_seen = false;
    } else {
      drain.request_fall = cycle_;
    }
    scoreboard.quiesce_request(drain_request_, cycle_);
  }
  if (ack_changed) {
    if (drain_ack_) {
      drain.ack_rise = cycle_;
      drain.ack_seen = true;
    } else {
      drain.ack_fall = cycle_;
    }
    scoreboard.quiesce_ack(drain_ack_, cycle_);
  }
  if (log_request_.aw_valid && !log_offer_waiting_) drain.log_offer = cycle_;
  log_offer_waiting_ = log_request_.aw_valid && !log_response_.aw_ready;
  if (drain_irq_ != drain_levels_seen_[4]) {
    if (drain_irq_) {
      ++drain.irq_rises;
      drain.irq_rise = cycle_;
    } else {
      drain.irq_fall = cycle_;
    }
  }

  const MemRequestPins& request = log_request_;
  const MemResponsePins& reply = log_response_;
  MemWEvent beat;
  const bool beat_taken = request.w_valid && reply.w_ready;
  if (beat_taken) {
    beat.cycle = cycle_;
    beat.serial = log_serial_[1]++;
    beat.data = request.w_data;
    beat.strb = request.w_strb;
    beat.last = request.w_last;
    scoreboard.log_beat(beat);
  }

  if (observers_.empty()) {
    drain_levels_seen_ = {drain_request_, drain_ack_, drain_done_, drain_ok_, drain_irq_};
    return;
  }

  if (drain_apb_pins_.psel && drain_apb_pins_.penable && drain_apb_pready_) {
    ApbEvent event;
    event.cycle = cycle_;
    event.addr = drain_apb_pins_.paddr;
    event.write = drain_apb_pins_.pwrite;
    event.wdata = drain_apb_pins_.pwdata;
    event.strb = drain_apb_pins_.pstrb;
    event.prot = drain_apb_pins_.pprot;
    event.rdata = drain_apb_prdata_;
    event.slverr = drain_apb_pslverr_;
    for (Observer* observer : observers_) observer->on_drain_apb(event);
  }

  if (!power_level_ || power_reported_low_) {
    PowerEvent event;
    event.cycle = cycle_;
    event.failing = !power_level_;
    for (Observer* observer : observers_) observer->on_power(event);
    power_reported_low_ = !power_level_;
  }

  auto level = [this](int index, bool value, void (Observer::*call)(const LevelEvent&)) {
    if (drain_levels_seen_[index] == value) return;
    drain_levels_seen_[index] = value;
    LevelEvent event;
    event.cycle = cycle_;
    event.level = value;
    for (Observer* observer : observers_) (observer->*call)(event);
  };
  level(0, drain_request_, &Observer::on_quiesce_req);
  level(1, drain_ack_, &Observer::on_quiesce_ack);

  if (request.aw_valid && reply.aw_ready) {
    AddrEvent event;
    event.cycle = cycle_;
    event.serial = log_serial_[0]++;
    event.id = request.aw_id;
    event.addr = request.aw_addr;
    event.len = request.aw_len;
    event.size = request.aw_size;
    event.burst = request.aw_burst;
    event.user = request.aw_user;
    for (Observer* observer : observers_) observer->on_log_aw(event);
  }
  if (beat_taken) {
    for (Observer* observer : observers_) observer->on_log_w(beat);
  }
  if (reply.b_valid && request.b_ready) {
    BEvent event;
    event.cycle = cycle_;
    event.serial = log_serial_[2]++;
    event.id = reply.b_id;
    event.resp = static_cast<Resp>(reply.b_resp);
    for (Observer* observer : observers_) observer->on_log_b(event);
  }

  level(2, drain_done_, &Observer::on_drain_done);
  level(3, drain_ok_, &Observer::on_drain_ok);
  level(4, drain_irq_, &Observer::on_drain_irq);
}

template <typename Event>
void Env::broadcast(void (Observer::*call)(const Event&), const Event& event) {
  for (Observer* observer : observers_) (observer->*call)(event);
}

void Env::notify_mirror() {
  if (reset_low_ || observers_.empty()) return;

  auto level = [this](int index, bool value, void (Observer::*call)(const LevelEvent&)) {
    if (mirror_levels_seen_[index] == value) return;
    mirror_levels_seen_[index] = value;
    LevelEvent event;
    event.cycle = cycle_;
    event.level = value;
    broadcast(call, event);
  };
  level(0, mirror_link_up_, &Observer::on_mirror_link_up);

  if (mirror_apb_pins_.psel && mirror_apb_pins_.penable && mirror_apb_pready_) {
    ApbEvent event;
    event.cycle = cycle_;
    event.addr = mirror_apb_pins_.paddr;
    event.write = mirror_apb_pins_.pwrite;
    event.wdata = mirror_apb_pins_.pwdata;
    event.strb = mirror_apb_pins_.pstrb;
    event.prot = mirror_apb_pins_.pprot;
    event.rdata = mirror_apb_prdata_;
    event.slverr = mirror_apb_pslverr_;
    broadcast(&Observer::on_mirror_apb, event);
  }

  const MemRequestPins& request = link_request_;
  const MemResponsePins& reply = link_response_;
  if (request.aw_valid && reply.aw_ready) {
    AddrEvent event;
    event.cycle = cycle_;
    event.serial = link_serial_[0]++;
    event.id = request.aw_id;
    event.addr = request.aw_addr;
    event.len = request.aw_len;
    event.size = request.aw_size;
    event.burst = request.aw_burst;
    event.user = request.aw_user;
    broadcast(&Observer::on_link_aw, event);
  }
  if (request.w_valid && reply.w_ready) {
    MemWEvent event;
    event.cycle = cycle_;
    event.serial = link_serial_[1]++;
    event.data = request.w_data;
    event.strb = request.w_strb;
    event.last = request.w_last;
    broadcast(&Observer::on_link_w, event);
  }
  if (reply.b_valid && request.b_ready) {
    BEvent event;
    event.cycle = cycle_;
    event.serial = link_serial_[2]++;
    event.id = reply.b_id;
    event.resp = static_cast<Resp>(reply.b_resp);
    broadcast(&Observer::on_link_b, event);
  }

  level(1, mirror_irq_, &Observer::on_mirror_irq);
}

void Env::step() {
  if (reset_low_) {
    for (int h = 0; h < kHosts; ++h) {
      host_in_request_[h] = AxiRequestPins{};
      host_out_response_[h] = AxiResponsePins{};
    }
    mem_response_ = MemResponsePins{};
    fw_request_ = AxiRequestPins{};
    apb_pins_ = ApbPins{};
    drain_apb_pins_ = ApbPins{};
    log_response_ = MemResponsePins{};
    link_response_ = MemResponsePins{};
    mirror_apb_pins_ = ApbPins{};
  } else {
    for (int h = 0; h < kHosts; ++h) {
      host[h]->drive(host_in_request_[h]);
      host_memory[h]->drive(host_out_response_[h], cycle_);
    }
    fabric->drive(mem_response_, cycle_);
    firmware->drive(fw_request_);
    firmware_apb->drive(apb_pins_);
    drain_apb->drive(drain_apb_pins_);
    fabric->drive_log(log_response_, cycle_);
    link->drive(link_response_, cycle_);
    mirror_apb->drive(mirror_apb_pins_);
  }

  drive_inputs();
  top_->clk = 0;
  top_->eval();

  // pwr_fail_n changes in the low phase, away from both edges
  power_level_ = !power.failing(cycle_);
  if (power.glitch(cycle_)) {
    top_->pwr_fail_n = 0;
    top_->eval();
  }
  top_->pwr_fail_n = power_level_;
  top_->eval();
  context_->timeInc(1);
  sample_outputs();
  check_rules();
  notify();
  notify_drain();
  notify_mirror();
  request_two_before_ = !reset_low_ && request_before_;
  request_before_ = !reset_low_ && drain_request_;
  ack_before_ = !reset_low_ && drain_ack_;
  ++cycles_since_reset_;
  if (!reset_low_) {
    for (int h = 0; h < kHosts; ++h) {
      if (link_sampled_[h] && !link_up_[h]) {
        std::vector<OpPtr> in_flight;
        host[h]->for_each_in_flight([&](const OpPtr& op) { in_flight.push_back(op); });
        scoreboard.link_down(h, in_flight);
      }
    }
    agents_observe();
    for (int h = 0; h < kHosts; ++h) {
      if (!link_sampled_[h] && link_up_[h]) scoreboard.link_up(h);
      link_sampled_[h] = link_up_[h];
    }
    if (snapshot_rate > 0 && random.chance(snapshot_rate)) {
      scoreboard.snapshot(fabric->image(), cycle_);
      SnapshotEvent event;
      event.cycle = cycle_;
      event.image = &fabric->image();
      for (Observer* observer : observers_) observer->on_snapshot(event);
    }
  }
  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  if (context_->gotError() && error_.empty()) {
    fail("an assertion failed by cycle " + std::to_string(cycle_) + ", see the message above");
  }
  ++cycle_;
  if (on_cycle) on_cycle();
}

void Env::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) step();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t timeout) {
  for (uint64_t count = 0; count < timeout; ++count) {
    if (done()) return true;
    step();
    if (!error().empty()) return false;
    if (hang_cycles && cycle_ - last_progress_ > hang_cycles) {
      std::string busy;
      for (int h = 0; h < kHosts; ++h) {
        if (!host[h]->idle()) busy += " host " + std::to_string(h) + " (" + host[h]->describe() + ")";
      }
      if (!link->idle() && cycle_ - last_link_b_ > hang_cycles)
        busy += " link (" + std::to_string(link->bursts_waiting_for_b()) + " B)";
      if (!busy.empty()) {
        fail("no host request completed for " + std::to_string(hang_cycles) + " cycles:" + busy);
        return false;
      }
      last_progress_ = cycle_;
    }
  }
  return done();
}

// firmware helpers

ApbOpPtr Env::apb(uint16_t addr, bool write, uint32_t data) { return apb_submit(*firmware_apb, addr, write, data); }

void Env::apb_write(uint16_t addr, uint32_t data) { apb_write_on(*firmware_apb, "APB", addr, data); }

uint32_t Env::apb_read(uint16_t addr) { return apb_read_on(*firmware_apb, "APB", addr); }

// one transfer on either APB requester, waited for, with PSLVERR as a failure
ApbOpPtr Env::apb_submit(ApbMaster& master, uint16_t addr, bool write, uint32_t data) {
  auto op = std::make_shared<ApbOp>();
  op->addr = addr;
  op->write = write;
  op->wdata = data;
  master.submit(op);
  return op;
}

void Env::apb_write_on(ApbMaster& master, const char* port, uint16_t addr, uint32_t data) {
  ApbOpPtr op = apb_submit(master, addr, true, data);
  if (!run_until([&] { return op->done; }, 1000)) {
    if (error().empty()) fail(std::string(port) + " write to " + hex(addr) + " never completed");
    return;
  }
  if (op->slverr) fail(std::string(port) + " write to " + hex(addr) + " got PSLVERR");
}

uint32_t Env::apb_read_on(ApbMaster& master, const char* port, uint16_t addr) {
  ApbOpPtr op = apb_submit(master, addr, false, 0);
  if (!run_until([&] { return op->done; }, 1000)) {
    if (error().empty()) fail(std::string(port) + " read of " + hex(addr) + " never completed");
    return 0;
  }
  if (op->slverr) fail(std::string(port) + " read of " + hex(addr) + " got PSLVERR");
  return op->rdata;
}

void Env::map_window(int index, int window, const WindowSetup& setup) {
  const uint16_t base = reg::kApbHostBase + index * reg::kApbHostStride + window * reg::kApbWinStride;
  apb_write(base + reg::kApbWinBaseLo, static_cast<uint32_t>(setup.base) & 0xFFFFF000u);
  apb_write(base + reg::kApbWinBaseHi, static_cast<uint32_t>(setup.base >> 32));
  apb_write(base + reg::kApbWinSize, static_cast<uint32_t>(setup.size_log2));
  apb_write(base + reg::kApbWinXlatLo, static_cast<uint32_t>(setup.xlat) & 0xFFFFF000u);
  apb_write(base + reg::kApbWinXlatHi, static_cast<uint32_t>(setup.xlat >> 32) & 0xFFFFF);
  apb_write(base + reg::kApbWinAttr, uint32_t(setup.read) | (uint32_t(setup.write) << 1) |
                                         (uint32_t(setup.persistent) << 2) | (uint32_t(setup.group & 3) << 4) |
                                         (uint32_t(setup.bar & 7) << 8));
  apb_write(reg::kApbHostBase + index * reg::kApbHostStride + reg::kApbWinSetEn, 1u << window);
}

// drain sequencer helpers

ApbOpPtr Env::drain_apb_op(uint8_t addr, bool write, uint32_t data) {
  return apb_submit(*drain_apb, addr, write, data);
}

void Env::drain_write(uint8_t addr, uint32_t data) { apb_write_on(*drain_apb, "drain APB", addr, data); }

uint32_t Env::drain_read(uint8_t addr) { return apb_read_on(*drain_apb, "drain APB", addr); }

void Env::drain_configure(const DrainSetup& setup) {
  drain_write(GDV_DRAIN_REG_LOG_ID, setup.log_id);
  drain_write(GDV_DRAIN_REG_LOG_ADDR_LO, static_cast<uint32_t>(setup.log_addr) & GDV_DRAIN_LOG_ADDR_LO_MASK);
  drain_write(GDV_DRAIN_REG_LOG_ADDR_HI, static_cast<uint32_t>(setup.log_addr >> 32) & GDV_DRAIN_LOG_ADDR_HI_MASK);
  drain_write(GDV_DRAIN_REG_FILTER, setup.filter);
  drain_write(GDV_DRAIN_REG_LIMIT, setup.drain_limit);
  drain_write(GDV_DRAIN_REG_LOG_LIMIT, setup.log_limit);
  drain_write(GDV_DRAIN_REG_IRQ_EN, setup.irq_enable);
  drain_write(GDV_DRAIN_REG_CTRL,
              (setup.power_fail ? GDV_DRAIN_CTRL_PF_EN : 0u) | (setup.log ? GDV_DRAIN_CTRL_LOG_EN : 0u));
}

ApbOpPtr Env::drain_command(uint32_t command) {
  ApbOpPtr op = drain_apb_op(GDV_DRAIN_REG_CMD, true, command);
  if (!run_until([&] { return op->done; }, 1000) && error().empty())
    fail("drain APB write of DRAIN_CMD " + hex(command) + " never completed");
  return op;
}

bool Env::wait_drain_done(uint64_t timeout) {
  if (run_until([&] { return power_controller.done; }, timeout)) return true;
  if (error().empty()) fail("drain_done not raised within " + std::to_string(timeout) + " cycles");
  return false;
}

bool Env::wait_drain_idle(uint64_t timeout) {
  const auto idle_state = [&] { return !drain_request_ && !drain_ack_ && !power_controller.done && drain_apb->idle(); };
  if (!run_until(idle_state, timeout)) {
    if (error().empty()) fail("drain sequencer not back to idle within " + std::to_string(timeout) + " cycles");
    return false;
  }
  const uint32_t state = drain_read(GDV_DRAIN_REG_STATE);
  if (GDV_DRAIN_STATE_STATE(state) != GDV_DRAIN_STATE_IDLE && error().empty())
    fail("DRAIN_STATE reads " + hex(state) + " after the release, not IDLE");
  return error().empty();
}

DrainLog Env::read_drain_log(uint64_t addr) {
  DrainLog words{};
  const uint64_t base = addr & ~uint64_t{GDV_DRAIN_LOG_BYTES - 1};
  for (int word = 0; word < 32; ++word) {
    for (int byte = 0; byte < 4; ++byte)
      words[word] |= uint32_t{fabric->memory().read(base + 4 * word + byte)} << (8 * byte);
  }
  return words;
}

DrainLog Env::snapshot_drain_log(uint64_t addr) const {
  DrainLog words{};
  const uint64_t base = addr & ~uint64_t{GDV_DRAIN_LOG_BYTES - 1};
  for (int word = 0; word < 32; ++word) {
    for (int byte = 0; byte < 4; ++byte) {
      uint8_t value = 0;
      fabric->snapshot().read(base + 4 * word + byte, &value, nullptr);
      words[word] |= uint32_t{value} << (8 * byte);
    }
  }
  return words;
}

// mirroring engine helpers

ApbOpPtr Env::mirror_apb_op(uint8_t addr, bool write, uint32_t data) {
  return apb_submit(*mirror_apb, addr, write, data);
}

void Env::mirror_write(uint8_t addr, uint32_t data) { apb_write_on(*mirror_apb, "mirror APB", addr, data); }

uint32_t Env::mirror_read(uint8_t addr) { return apb_read_on(*mirror_apb, "mirror APB", addr); }

// host helpers

OpPtr Env::host_write(int index, uint32_t id, uint64_t addr, const std::vector<uint8_t>& bytes, uint8_t bar) {
  OpPtr op = make_write(id, addr, bytes, bar);
  host[index]->submit(op);
  return op;
}

OpPtr Env::host_read(int index, uint32_t id, uint64_t addr, int bytes, uint8_t bar) {
  OpPtr op = make_read(id, addr, bytes, bar);
  host[index]->submit(op);
  return op;
}

OpPtr Env::reg_write(int index, uint32_t offset, uint32_t value, uint32_t id) {
  std::vector<uint8_t> bytes = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16), uint8_t(value >> 24)};
  return host_write(index, id, offset, bytes, 0);
}

OpPtr Env::reg_read(int index, uint32_t offset, uint32_t id) { return host_read(index, id, offset, 4, 0); }

uint32_t Env::read_word(const OpPtr& op) {
  const uint32_t lane = (op->addr >> 2) & 7;
  if (op->rdata.size() < 32) return 0;
  uint32_t value = 0;
  for (int byte = 0; byte < 4; ++byte) value |= uint32_t{op->rdata[lane * 4 + byte]} << (8 * byte);
  return value;
}

bool Env::wait_op(const OpPtr& op, uint64_t timeout) {
  if (run_until([&] { return op->done; }, timeout)) return true;
  if (!error().empty()) return false;
  fail(std::string(op->write ? "write to " : "read of ") + hex(op->addr) + " id " + hex(op->id) +
       " not answered within " + std::to_string(timeout) + " cycles");
  return false;
}

uint32_t Env::reg_read_wait(int index, uint32_t offset) {
  OpPtr op = reg_read(index, offset);
  if (!wait_op(op)) return 0;
  return read_word(op);
}

void Env::setup_group(int index, int group, uint16_t coalesce, bool unmask) {
  const uint32_t block = reg::kGroupBase + group * reg::kGroupStride;
  const uint64_t record = record_address(index, group);
  reg_write(index, block + reg::kRecordLo, static_cast<uint32_t>(record));
  reg_write(index, block + reg::kRecordHi, static_cast<uint32_t>(record >> 32));
  reg_write(index, block + reg::kCoalesce, coalesce);
  const uint32_t entry = reg::kMsixTable + group * reg::kMsixStride;
  reg_write(index, entry + 0x0, static_cast<uint32_t>(msix_address(index, group)));
  reg_write(index, entry + 0x4, static_cast<uint32_t>(msix_address(index, group) >> 32));
  reg_write(index, entry + 0x8, msix_data(index, group));
  OpPtr last = reg_write(index, entry + 0xC, unmask ? 0 : 1);
  wait_op(last);
}

bool Env::idle() const {
  for (int h = 0; h < kHosts; ++h) {
    if (!host[h]->idle() || !host_memory[h]->idle()) return false;
  }
  return fabric->idle() && firmware->idle() && firmware_apb->idle() && drain_apb->idle() && link->idle() &&
         mirror_apb->idle() && bridge_memory.idle();
}

bool Env::finish(uint64_t timeout) {
  if (!run_until([&] { return idle() && scoreboard.settled(); }, timeout)) {
    if (error().empty()) {
      std::string busy;
      for (int h = 0; h < kHosts; ++h) {
        if (!host[h]->idle()) busy += " host " + std::to_string(h) + " (" + host[h]->describe() + ")";
        if (!host_memory[h]->idle()) busy += " host" + std::to_string(h) + "-memory";
      }
      if (!fabric->idle()) busy += " fabric(" + std::to_string(fabric->writes_waiting_for_b()) + " B)";
      if (!link->idle()) busy += " link(" + std::to_string(link->bursts_waiting_for_b()) + " B)";
      if (!bridge_memory.idle())
        busy += " bridge memory port(" + std::to_string(bridge_memory.writes_waiting_for_b()) + " B)";
      if (!firmware->idle()) busy += " firmware";
      if (!mirror_apb->idle()) busy += " mirror apb";
      if (!scoreboard.settled()) busy += " writes or records still due";
      fail("ports not idle after " + std::to_string(timeout) + " cycles:" + busy);
    }
    return false;
  }

  // one more access per host, answered, then everything idle again
  run(64);
  for (int h = 0; h < kHosts; ++h) {
    OpPtr op = reg_read(h, reg::kId, 0x7F);
    if (!wait_op(op, 5000)) return false;
  }
  run(64);
  if (!idle()) {
    std::string busy;
    for (int h = 0; h < kHosts; ++h) {
      if (!host[h]->idle()) busy += " host " + std::to_string(h) + " (" + host[h]->describe() + ")";
      if (!host_memory[h]->idle()) busy += " host " + std::to_string(h) + " memory";
    }
    if (!fabric->idle()) busy += " fabric (" + std::to_string(fabric->writes_waiting_for_b()) + " B)";
    if (!link->idle()) busy += " link (" + std::to_string(link->bursts_waiting_for_b()) + " B)";
    if (!bridge_memory.idle()) busy += " bridge memory port";
    if (!firmware->idle()) busy += " firmware";
    if (!firmware_apb->idle()) busy += " apb";
    if (!mirror_apb->idle()) busy += " mirror apb";
    fail("ports not idle after the final accesses:" + busy);
  }
  scoreboard.end_checks(fabric->memory(), fabric->image(), cycle_);
  for (Observer* model : models_) model->on_end(cycle_);
  return error().empty();
}

}  // namespace gdv
