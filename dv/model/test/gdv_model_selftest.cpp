#include <array>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "../../../include/gdv_drain_regs.h"
#include "gdv_model.h"

namespace {

using gdv::Resp;
using gdv::model::ReferenceModel;

constexpr uint64_t kWindowBase = 0x0000001000000000ull;
constexpr uint64_t kWindowXlat = 0x0000000000100000ull;
constexpr uint32_t kAttrGroup1 = 0x1 | 0x2 | 0x4 | (1u << 4) | (2u << 8);
constexpr uint64_t kRecordAddr = 0x2000;
constexpr uint64_t kMessageAddr = 0x3000;

// drives one model with handshakes as the harness reports them
class Driver {
 public:
  Driver() {
    gdv::ResetEvent event;
    event.cycle = 0;
    event.asserted = true;
    model.on_reset(event);
    event.cycle = 4;
    event.asserted = false;
    model.on_reset(event);
    cycle = 10;
  }

  void tick(uint64_t cycles = 1) { cycle += cycles; }

  void apb(uint16_t addr, bool write, uint32_t data, bool slverr = false) {
    gdv::ApbEvent event;
    event.cycle = cycle;
    event.addr = addr;
    event.write = write;
    event.strb = write ? 0xF : 0;
    if (write) {
      event.wdata = data;
    } else {
      event.rdata = data;
    }
    event.slverr = slverr;
    model.on_apb(event);
    tick(2);
  }

  void link(int host, bool up) {
    gdv::LinkEvent event;
    event.cycle = cycle;
    event.host = host;
    event.up = up;
    model.on_link(event);
  }

  gdv::AddrEvent address(int host, uint32_t id, uint64_t addr, uint8_t len, uint8_t size, uint8_t user,
                         uint64_t& serial) {
    gdv::AddrEvent event;
    event.cycle = cycle;
    event.host = host;
    event.serial = serial++;
    event.id = id;
    event.addr = addr;
    event.len = len;
    event.size = size;
    event.burst = 1;
    event.user = user;
    return event;
  }

  void host_aw(int host, uint32_t id, uint64_t addr, uint8_t len, uint8_t user = 2) {
    model.on_host_in_aw(address(host, id, addr, len, 5, user, serial_[host][0]));
  }
  void host_ar(int host, uint32_t id, uint64_t addr, uint8_t len, uint8_t user = 2) {
    model.on_host_in_ar(address(host, id, addr, len, 5, user, serial_[host][1]));
  }
  void host_w(int host, const std::vector<uint8_t>& bytes, uint32_t strb, bool last) {
    gdv::WideWEvent event;
    event.cycle = cycle;
    event.host = host;
    event.serial = serial_[host][2]++;
    for (size_t byte = 0; byte < 32 && byte < bytes.size(); ++byte) event.data[byte] = bytes[byte];
    event.strb = strb;
    event.last = last;
    model.on_host_in_w(event);
  }
  void host_b(int host, uint32_t id, Resp resp = Resp::okay) {
    gdv::BEvent event;
    event.cycle = cycle;
    event.host = host;
    event.id = id;
    event.resp = resp;
    model.on_host_in_b(event);
  }
  void host_r(int host, uint32_t id, const std::vector<uint8_t>& bytes, bool last, Resp resp = Resp::okay) {
    gdv::WideREvent event;
    event.cycle = cycle;
    event.host = host;
    event.id = id;
    for (size_t byte = 0; byte < 32 && byte < bytes.size(); ++byte) event.data[byte] = bytes[byte];
    event.resp = resp;
    event.last = last;
    model.on_host_in_r(event);
  }

  // register access through BAR 0, data placed in lane offset[4:2]
  void reg_write(int host, uint32_t offset, uint32_t value, uint32_t id = 0x40, Resp resp = Resp::okay) {
    host_aw(host, id, offset, 0, 0);
    tick();
    std::vector<uint8_t> bytes(32, 0);
    const int lane = (offset >> 2) & 7;
    for (int byte = 0; byte < 4; ++byte) bytes[lane * 4 + byte] = static_cast<uint8_t>(value >> (8 * byte));
    host_w(host, bytes, 0xFu << (4 * lane), true);
    tick();
    host_b(host, id, resp);
    tick();
  }
  void reg_read(int host, uint32_t offset, uint32_t value, uint32_t id = 0x41) {
    host_ar(host, id, offset, 0, 0);
    tick(2);
    std::vector<uint8_t> bytes(32, 0);
    const int lane = (offset >> 2) & 7;
    for (int byte = 0; byte < 4; ++byte) bytes[lane * 4 + byte] = static_cast<uint8_t>(value >> (8 * byte));
    host_r(host, id, bytes, true);
    tick();
  }

  void mem_aw(uint32_t id, uint64_t addr, uint8_t len, bool persistent) {
    model.on_mem_aw(address(-1, id, addr, len, 6, persistent ? 1 : 0, mem_serial_[0]));
  }
  void mem_w(const std::vector<uint8_t>& bytes, uint64_t strb, bool last) {
    gdv::MemWEvent event;
    event.cycle = cycle;
    event.serial = mem_serial_[1]++;
    for (size_t byte = 0; byte < 64 && byte < bytes.size(); ++byte) event.data[byte] = bytes[byte];
    event.strb = strb;
    event.last = last;
    model.on_mem_w(event);
  }
  void mem_b(uint32_t id, Resp resp = Resp::okay) {
    gdv::BEvent event;
    event.cycle = cycle;
    event.id = id;
    event.resp = resp;
    model.on_mem_b(event);
  }
  void mem_ar(uint32_t id, uint64_t addr, uint8_t len) {
    model.on_mem_ar(address(-1, id, addr, len, 6, 0, mem_serial_[3]));
  }
  void mem_r(uint32_t id, const std::vector<uint8_t>& bytes, bool last, Resp resp = Resp::okay) {
    gdv::MemREvent event;
    event.cycle = cycle;
    event.id = id;
    for (size_t byte = 0; byte < 64 && byte < bytes.size(); ++byte) event.data[byte] = bytes[byte];
    event.resp = resp;
    event.last = last;
    model.on_mem_r(event);
  }

  void out_aw(int host, uint32_t id, uint64_t addr) {
    model.on_host_out_aw(address(host, id, addr, 0, 5, 0, out_serial_));
  }
  void out_w(int host, const std::vector<uint8_t>& bytes, uint32_t strb) {
    gdv::WideWEvent event;
    event.cycle = cycle;
    event.host = host;
    for (size_t byte = 0; byte < 32 && byte < bytes.size(); ++byte) event.data[byte] = bytes[byte];
    event.strb = strb;
    event.last = true;
    model.on_host_out_w(event);
  }

  void out_b(int host, uint32_t id, Resp resp = Resp::okay) {
    gdv::BEvent event;
    event.cycle = cycle;
    event.host = host;
    event.id = id;
    event.resp = resp;
    model.on_host_out_b(event);
  }

  void fw_aw(uint32_t id, uint64_t addr, uint8_t len) {
    model.on_fw_aw(address(-1, id, addr, len, 5, 0, fw_serial_));
  }
  void fw_w(const std::vector<uint8_t>& bytes, bool last) {
    gdv::WideWEvent event;
    event.cycle = cycle;
    for (size_t byte = 0; byte < 32 && byte < bytes.size(); ++byte) event.data[byte] = bytes[byte];
    event.strb = 0xFFFFFFFF;
    event.last = last;
    model.on_fw_w(event);
  }
  void fw_b(uint32_t id, Resp resp) {
    gdv::BEvent event;
    event.cycle = cycle;
    event.id = id;
    event.resp = resp;
    model.on_fw_b(event);
  }

  // a record {group, tag, sequence, status} in lane addr[4]
  void record(int host, uint64_t addr, int group, uint16_t tag, uint16_t seq, uint8_t status) {
    out_aw(host, 0x100, addr);
    tick();
    std::vector<uint8_t> bytes(32, 0);
    const int lane = (addr >> 4) & 1;
    const uint32_t words[4] = {tag | uint32_t(group) << 16 | uint32_t(status) << 24, seq, uint32_t(host), 0};
    for (int word = 0; word < 4; ++word) {
      for (int byte = 0; byte < 4; ++byte) bytes[lane * 16 + word * 4 + byte] = uint8_t(words[word] >> (8 * byte));
    }
    out_w(host, bytes, 0xFFFFu << (16 * lane));
    tick();
  }
  void message(int host, uint64_t addr, uint32_t data) {
    out_aw(host, 0x101, addr);
    tick();
    std::vector<uint8_t> bytes(32, 0);
    const int lane = (addr >> 2) & 7;
    for (int byte = 0; byte < 4; ++byte) bytes[lane * 4 + byte] = uint8_t(data >> (8 * byte));
    out_w(host, bytes, 0xFu << (4 * lane));
    tick();
  }

  // drain sequencer ports, reported at the current cycle without advancing it
  void at(uint64_t next) { cycle = next; }
  void drain_access(uint16_t addr, bool write, uint32_t data, bool slverr) {
    gdv::ApbEvent event;
    event.cycle = cycle;
    event.addr = addr;
    event.write = write;
    event.strb = write ? 0xF : 0;
    if (write) {
      event.wdata = data;
    } else {
      event.rdata = data;
    }
    event.slverr = slverr;
    model.on_drain_apb(event);
  }
  void drain_write(uint16_t addr, uint32_t data, bool slverr = false) { drain_access(addr, true, data, slverr); }
  void drain_read(uint16_t addr, uint32_t data) { drain_access(addr, false, data, false); }
  void power(bool failing) {
    gdv::PowerEvent event;
    event.cycle = cycle;
    event.failing = failing;
    model.on_power(event);
  }
  gdv::LevelEvent level(bool value) const {
    gdv::LevelEvent event;
    event.cycle = cycle;
    event.level = value;
    return event;
  }
  void request(bool value) { model.on_quiesce_req(level(value)); }
  void ack(bool value) { model.on_quiesce_ack(level(value)); }
  void done(bool value) { model.on_drain_done(level(value)); }
  void ok(bool value) { model.on_drain_ok(level(value)); }
  void irq(bool value) { model.on_drain_irq(level(value)); }
  void log_aw(uint32_t id, uint64_t addr) { model.on_log_aw(address(-1, id, addr, 1, 6, 1, log_serial_)); }
  void log_w(const std::array<uint8_t, 128>& data, int beat) {
    gdv::MemWEvent event;
    event.cycle = cycle;
    for (int byte = 0; byte < 64; ++byte) event.data[byte] = data[64 * beat + byte];
    event.strb = ~uint64_t{0};
    event.last = beat == 1;
    model.on_log_w(event);
  }
  void log_b(uint32_t id, Resp resp = Resp::okay) {
    gdv::BEvent event;
    event.cycle = cycle;
    event.id = id;
    event.resp = resp;
    model.on_log_b(event);
  }

  void end() { model.on_end(cycle); }

  ReferenceModel model;
  uint64_t cycle = 0;
  uint64_t scratch = 0;

 private:
  uint64_t serial_[gdv::kHosts][3] = {};
  uint64_t mem_serial_[4] = {};
  uint64_t out_serial_ = 0;
  uint64_t fw_serial_ = 0;
  uint64_t log_serial_ = 0;
};

std::vector<uint8_t> pattern(int count, uint8_t seed) {
  std::vector<uint8_t> bytes(count);
  for (int byte = 0; byte < count; ++byte) bytes[byte] = static_cast<uint8_t>(seed + 7 * byte);
  return bytes;
}

std::vector<uint8_t> slice(const std::vector<uint8_t>& bytes, size_t first, size_t count) {
  return std::vector<uint8_t>(bytes.begin() + first, bytes.begin() + first + count);
}

// window 0 of host 0: 1 MiB at kWindowBase, translated to kWindowXlat, persistent, group 1, BAR 2
void map_window(Driver& driver, uint32_t attr = kAttrGroup1) {
  driver.apb(0x1000, true, static_cast<uint32_t>(kWindowBase));
  driver.apb(0x1004, true, static_cast<uint32_t>(kWindowBase >> 32));
  driver.apb(0x1008, true, 20);
  driver.apb(0x100C, true, static_cast<uint32_t>(kWindowXlat));
  driver.apb(0x1010, true, 0);
  driver.apb(0x1014, true, attr);
  driver.apb(0x1204, true, 1);
}

// group 1 records to kRecordAddr, vector 1 unmasked
void setup_group(Driver& driver) {
  driver.reg_write(0, 0x120, static_cast<uint32_t>(kRecordAddr));
  driver.reg_write(0, 0x124, 0);
  driver.reg_write(0, 0x810, static_cast<uint32_t>(kMessageAddr));
  driver.reg_write(0, 0x814, 0);
  driver.reg_write(0, 0x818, 0x55);
  driver.reg_write(0, 0x81C, 0);
}

// 64 bytes at window offset 0x1040 reach memory 0x101040 as one row
void write_64(Driver& driver, const std::vector<uint8_t>& data, Resp mem_resp = Resp::okay) {
  driver.host_aw(0, 3, kWindowBase + 0x1040, 1);
  driver.tick();
  driver.host_w(0, slice(data, 0, 32), 0xFFFFFFFF, false);
  driver.tick();
  driver.host_w(0, slice(data, 32, 32), 0xFFFFFFFF, true);
  driver.tick();
  driver.host_b(0, 3);
  driver.tick();
  driver.mem_aw(0, kWindowXlat + 0x1040, 0, true);
  driver.tick();
  driver.mem_w(data, ~uint64_t{0}, true);
  driver.tick(5);
  driver.mem_b(0, mem_resp);
  driver.tick();
}

// host side of a 64-byte write at window offset, answered OKAY before it reaches memory
void host_write_64(Driver& driver, uint64_t offset, const std::vector<uint8_t>& data) {
  driver.host_aw(0, 3, kWindowBase + offset, 1);
  driver.tick();
  driver.host_w(0, slice(data, 0, 32), 0xFFFFFFFF, false);
  driver.tick();
  driver.host_w(0, slice(data, 32, 32), 0xFFFFFFFF, true);
  driver.tick();
  driver.host_b(0, 3);
  driver.tick();
}

void mem_write_64(Driver& driver, uint64_t offset, const std::vector<uint8_t>& data) {
  driver.mem_aw(0, kWindowXlat + offset, 0, true);
  driver.tick();
  driver.mem_w(data, ~uint64_t{0}, true);
  driver.tick();
}

// FLUSH_REQ 1 and its record, then 65,535 FLUSH_SYNCs and a second FLUSH_REQ that takes sequence 1 again
void sync_wrap(Driver& d) {
  map_window(d);
  setup_group(d);
  d.reg_write(0, 0x010, (1u << 16) | 0x01);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x01, 1, 1);
  d.message(0, kMessageAddr, 0x55);
  for (uint32_t seq = 2; seq <= 0x10000; ++seq) d.reg_read(0, 0x024, (1u << 16) | (seq & 0xFFFF));
  d.reg_write(0, 0x010, (1u << 16) | 0x02);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x02, 1, 1);
  d.message(0, kMessageAddr, 0x55);
  d.end();
}

// flush 1 waits for the first write while the first clear is recorded with sequence 2, the write at 0x1080 fails
// while flush 2 waits for the one at 0x10C0, and the second clear (sequence 3) is ignored, so flush 3 reports error
void ignored_clear(Driver& d, uint8_t flush3_status) {
  map_window(d);
  setup_group(d);
  host_write_64(d, 0x1040, pattern(64, 1));
  mem_write_64(d, 0x1040, pattern(64, 1));
  d.reg_write(0, 0x010, (1u << 16) | 0x01);
  d.reg_write(0, 0x12C, 1);
  host_write_64(d, 0x1080, pattern(64, 2));
  host_write_64(d, 0x10C0, pattern(64, 3));
  d.reg_write(0, 0x010, (1u << 16) | 0x02);
  host_write_64(d, 0x1100, pattern(64, 4));
  mem_write_64(d, 0x1080, pattern(64, 2));
  mem_write_64(d, 0x10C0, pattern(64, 3));
  mem_write_64(d, 0x1100, pattern(64, 4));
  d.tick(4);
  d.mem_b(0);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x01, 1, 1);
  d.message(0, kMessageAddr, 0x55);
  d.mem_b(0, Resp::slverr);
  d.tick(2);
  d.reg_write(0, 0x12C, 1);
  d.reg_read(0, 0x000, 0x47440100);
  d.reg_write(0, 0x010, (1u << 16) | 0x03);
  d.tick(10);
  d.mem_b(0);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x02, 2, 2);
  d.message(0, kMessageAddr, 0x55);
  d.mem_b(0);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x03, 3, flush3_status);
  d.message(0, kMessageAddr, 0x55);
  d.reg_read(0, 0x12C, 1);
  d.end();
}

// the error write and flush 1 are done before the clear, which then waits only for the ring to drain
void clear_on_drain(Driver& d, uint32_t grp_err) {
  map_window(d);
  setup_group(d);
  write_64(d, pattern(64, 5), Resp::slverr);
  host_write_64(d, 0x1080, pattern(64, 6));
  mem_write_64(d, 0x1080, pattern(64, 6));
  d.reg_write(0, 0x010, (1u << 16) | 0x01);
  d.reg_write(0, 0x12C, 1);
  d.reg_read(0, 0x000, 0x47440100);
  d.tick(10);
  d.mem_b(0);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x01, 1, 2);
  d.message(0, kMessageAddr, 0x55);
  d.tick(3);
  d.reg_read(0, 0x12C, grp_err);
  d.end();
}

// a read of 64 bytes that waits in the lookup past the window disable, or an ordinary one answered SLVERR
void late_lookup_read(Driver& d, bool disable) {
  map_window(d);
  d.host_ar(0, 4, kWindowBase + 0x1040, 1);
  d.tick(6);
  if (disable) d.apb(0x1208, true, 1);
  d.tick();
  d.host_r(0, 4, std::vector<uint8_t>(32, 0), false, Resp::slverr);
  d.tick();
  d.host_r(0, 4, std::vector<uint8_t>(32, 0), true, Resp::slverr);
  d.tick(3);
  d.reg_read(0, 0x514, 1);
  d.apb(0x120C, false, 0);
  d.end();
}

// the link falls while beat 0 of a read waits on R
void read_across_fall(Driver& d, bool second_with_data) {
  map_window(d);
  const std::vector<uint8_t> data = pattern(64, 0x21);
  write_64(d, data);
  d.host_ar(0, 4, kWindowBase + 0x1040, 1);
  d.tick(3);
  d.mem_ar(9, kWindowXlat + 0x1040, 0);
  d.tick(4);
  d.mem_r(9, data, true);
  d.tick(2);
  d.link(0, false);
  d.tick();
  d.host_r(0, 4, slice(data, 0, 32), false);
  d.tick();
  if (second_with_data) {
    d.host_r(0, 4, slice(data, 32, 32), true);
  } else {
    d.host_r(0, 4, std::vector<uint8_t>(32, 0), true, Resp::slverr);
  }
  d.tick(4);
  d.link(0, true);
  d.tick(2);
  d.end();
}

// window (1, 0) forwards firmware 0x40000000 to host 1, and the host fails the write as OUT_SET_EN is written
void out_fault_against_enable(Driver& d, int enable_delay, uint32_t out_en) {
  d.apb(0x2000 + 0x20 * 8, true, 0x40000000);
  d.apb(0x2008 + 0x20 * 8, true, 16);
  d.apb(0x200C + 0x20 * 8, true, 0);
  d.apb(0x2010 + 0x20 * 8, true, 0x9);
  d.apb(0x2414, true, 1);
  d.fw_aw(3, 0x40000100, 0);
  d.tick();
  d.fw_w(pattern(32, 4), true);
  d.tick();
  d.model.on_host_out_aw(d.address(1, 3, 0x900000100ull, 0, 5, 0, d.scratch));
  d.tick();
  gdv::WideWEvent beat;
  beat.cycle = d.cycle;
  beat.host = 1;
  const std::vector<uint8_t> bytes = pattern(32, 4);
  for (int byte = 0; byte < 32; ++byte) beat.data[byte] = bytes[byte];
  beat.strb = 0xFFFFFFFF;
  beat.last = true;
  d.model.on_host_out_w(beat);
  d.tick(3);
  d.out_b(1, 3, Resp::slverr);
  d.tick(enable_delay);
  d.apb(0x2414, true, 1);
  d.fw_b(3, Resp::slverr);
  d.tick(12);
  d.apb(0x2410, false, out_en);
}

// drain log image: beat 0 words from the list, beat 1 the GRP_SEQ words
std::array<uint8_t, 128> drain_log(const std::vector<uint32_t>& words, const std::vector<uint32_t>& sequences = {}) {
  std::array<uint8_t, 128> data{};
  auto put = [&](int word, uint32_t value) {
    for (int byte = 0; byte < 4; ++byte) data[4 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
  };
  for (size_t word = 0; word < words.size(); ++word) put(static_cast<int>(word), words[word]);
  for (size_t word = 0; word < sequences.size(); ++word) put(16 + static_cast<int>(word), sequences[word]);
  return data;
}

constexpr uint64_t kLogAddr = 0x100200000ull;

// a START with logging on and an idle bridge: acknowledged 3 cycles after the request, B after 8 cycles of LOG
void idle_drain(Driver& d, uint32_t ack_time_word, Resp log_resp, bool ok) {
  d.at(10);
  d.drain_write(GDV_DRAIN_REG_LOG_ID, 0x1234ABCD);
  d.at(12);
  d.drain_write(GDV_DRAIN_REG_LOG_ADDR_LO, static_cast<uint32_t>(kLogAddr));
  d.at(14);
  d.drain_write(GDV_DRAIN_REG_LOG_ADDR_HI, static_cast<uint32_t>(kLogAddr >> 32));
  d.at(16);
  d.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_LOG_EN);
  d.at(18);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(19);
  d.request(true);
  d.at(20);
  d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_QUIESCE | GDV_DRAIN_STATE_REQUEST | GDV_DRAIN_STATE_CAUSE_START);
  d.at(22);
  d.ack(true);

  // quiesce ends at 22, GATHER runs 23 to 41, LOG starts at 42
  const std::array<uint8_t, 128> log =
      drain_log({GDV_DRAIN_LOG_SIGNATURE, 0x1234ABCD, 1,
                 GDV_DRAIN_LOG_FLAG_CAUSE_START | GDV_DRAIN_LOG_FLAG_CLEAN | GDV_DRAIN_LOG_FLAG_PROTECTED, ack_time_word,
                 3});
  d.at(42);
  d.log_aw(1, kLogAddr);
  d.log_w(log, 0);
  d.at(43);
  d.log_w(log, 1);
  d.at(50);
  d.log_b(1, log_resp);
  d.at(51);
  d.done(true);
  if (ok) d.ok(true);
  const uint32_t status = GDV_DRAIN_STATUS_DONE | (log_resp == Resp::okay ? 0 : GDV_DRAIN_STATUS_LOG_ERR);
  d.at(53);
  d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_DONE | GDV_DRAIN_STATE_REQUEST | GDV_DRAIN_STATE_ACK |
                                        GDV_DRAIN_STATE_DONE_OUT | (ok ? GDV_DRAIN_STATE_OK_OUT : 0) |
                                        GDV_DRAIN_STATE_CAUSE_START | GDV_DRAIN_STATE_CLEAN);
  d.at(55);
  d.drain_read(GDV_DRAIN_REG_STATUS, status);
  d.at(57);
  d.drain_read(GDV_DRAIN_REG_ACK_TIME, 3);
  d.at(59);
  d.drain_read(GDV_DRAIN_REG_DONE_TIME, 32);
  d.at(60);
  d.drain_read(GDV_DRAIN_REG_COUNT, 1);
  d.at(62);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE);
  d.at(63);
  d.request(false);
  d.done(false);
  if (ok) d.ok(false);
  d.at(64);
  d.ack(false);
  d.at(66);
  d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_CAUSE_START | GDV_DRAIN_STATE_CLEAN);
  d.at(68);
  d.end();
}

// a write of host 0 whose W beats never come holds the quiesce past DRAIN_LIMIT 8; TIMEOUT raises the interrupt
void timeout_drain(Driver& d, uint32_t busy_word) {
  map_window(d);
  d.at(24);
  d.drain_write(GDV_DRAIN_REG_LIMIT, 8);
  d.at(25);
  d.drain_write(GDV_DRAIN_REG_IRQ_EN, GDV_DRAIN_STATUS_TIMEOUT);
  d.at(26);
  d.host_aw(0, 3, kWindowBase + 0x1040, 1);
  d.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_LOG_EN);
  d.at(28);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(29);
  d.request(true);

  // k reaches the limit at 37, so GATHER runs 38 to 56 and LOG starts at 57; TIMEOUT is set from 38
  d.at(39);
  d.irq(true);
  const std::array<uint8_t, 128> log = drain_log({GDV_DRAIN_LOG_SIGNATURE, 0, 1,
                                                  GDV_DRAIN_LOG_FLAG_CAUSE_START | GDV_DRAIN_LOG_FLAG_TIMEOUT,
                                                  GDV_DRAIN_TIME_NONE, 8, 0, 0, busy_word});
  d.at(57);
  d.log_aw(1, 0);
  d.log_w(log, 0);
  d.at(58);
  d.log_w(log, 1);
  d.at(60);
  d.log_b(1);
  d.at(61);
  d.done(true);
  d.at(63);
  d.drain_read(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_TIMEOUT | GDV_DRAIN_STATUS_DONE);
  d.at(64);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE);
  d.at(65);
  d.request(false);
  d.done(false);
  d.at(66);
  d.drain_write(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_TIMEOUT);
  d.at(68);
  d.irq(false);
  d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_CAUSE_START);
  d.at(70);
  d.drain_read(GDV_DRAIN_REG_ACK_TIME, GDV_DRAIN_TIME_NONE);
}

// a filtered warning starts the drain at 20, when a DRAIN_LIMIT write of 2 must be refused; RELEASE is refused
// while the warning is still up and accepted once it has cleared
void power_drain(Driver& d, bool limit_refused) {
  d.at(10);
  d.drain_write(GDV_DRAIN_REG_FILTER, 4);
  d.at(12);
  d.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_PF_EN);
  d.at(13);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE, true);

  // low from 14 to 50: synchronized 16 to 52, filtered 20 to 53
  for (uint64_t cycle = 14; cycle <= 60; ++cycle) {
    d.at(cycle);
    if (cycle <= 51) d.power(cycle <= 50);
    if (cycle == 18) d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_SYNCED);
    if (cycle == 20) d.drain_write(GDV_DRAIN_REG_LIMIT, 2, limit_refused);
    if (cycle == 21) d.request(true);
    if (cycle == 24) d.ack(true);
    if (cycle == 44) {
      d.done(true);
      d.ok(true);
    }
    if (cycle == 46) d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE, true);
    if (cycle == 48) {
      d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_DONE | GDV_DRAIN_STATE_REQUEST | GDV_DRAIN_STATE_ACK |
                                            GDV_DRAIN_STATE_DONE_OUT | GDV_DRAIN_STATE_OK_OUT |
                                            GDV_DRAIN_STATE_FILTERED | GDV_DRAIN_STATE_SYNCED |
                                            GDV_DRAIN_STATE_CAUSE_PF | GDV_DRAIN_STATE_CLEAN);
    }
    if (cycle == 56) d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE);
    if (cycle == 57) {
      d.request(false);
      d.done(false);
      d.ok(false);
    }
    if (cycle == 58) d.ack(false);
    if (cycle == 60) d.drain_read(GDV_DRAIN_REG_LIMIT, 0x100000);
  }
  d.at(62);
  d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_CAUSE_PF | GDV_DRAIN_STATE_CLEAN);
  d.at(64);
  d.end();
}

// a warning of 3 cycles under DRAIN_FILTER 4 with PF_EN set, and the GLITCH interrupt
void glitch(Driver& d, bool drain_starts) {
  d.at(10);
  d.drain_write(GDV_DRAIN_REG_FILTER, 4);
  d.at(12);
  d.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_PF_EN);
  d.at(13);
  d.drain_write(GDV_DRAIN_REG_IRQ_EN, GDV_DRAIN_STATUS_GLITCH);
  for (uint64_t cycle = 20; cycle <= 23; ++cycle) {
    d.at(cycle);
    d.power(cycle <= 22);
  }
  d.drain_read(GDV_DRAIN_REG_STATE, GDV_DRAIN_STATE_SYNCED);
  if (drain_starts) {
    d.at(25);
    d.request(true);
  }
  d.at(27);
  d.irq(true);
  d.at(28);
  d.drain_read(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_GLITCH);
  d.at(30);
  d.drain_read(GDV_DRAIN_REG_GLITCH_COUNT, 1);
  d.at(32);
  d.drain_write(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_GLITCH);
  d.at(34);
  d.irq(false);
  d.at(36);
  d.drain_read(GDV_DRAIN_REG_STATE, 0);
  d.at(40);
  d.end();
}

// host 0 writes 64 bytes with its AW in the cycle the request rises; a host AR follows at the given cycle
void drain_with_write(Driver& d, uint64_t ack_cycle, uint64_t ar_cycle) {
  map_window(d);
  const std::vector<uint8_t> data = pattern(64, 0x44);
  d.at(24);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(25);
  d.host_aw(0, 3, kWindowBase + 0x1040, 1);
  d.request(true);
  for (uint64_t cycle = 26; cycle <= 60; ++cycle) {
    d.at(cycle);
    if (cycle == ar_cycle) d.host_ar(0, 4, kWindowBase + 0x2000, 0);
    if (cycle == 26) d.host_w(0, slice(data, 0, 32), 0xFFFFFFFF, false);
    if (cycle == 27) d.host_w(0, slice(data, 32, 32), 0xFFFFFFFF, true);
    if (cycle == 28) d.host_b(0, 3);
    if (cycle == 29) d.mem_aw(0, kWindowXlat + 0x1040, 0, true);
    if (cycle == 30) d.mem_w(data, ~uint64_t{0}, true);
    if (cycle == 35) d.mem_b(0);
    if (cycle == ack_cycle) d.ack(true);
    if (cycle == ack_cycle + 20) {
      d.done(true);
      d.ok(true);
    }
  }
}

// a reset during QUIESCE; the request is seen low again from the release, when the observer reports levels again
void reset_in_drain(Driver& d, bool request_seen_low) {
  d.at(10);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(11);
  d.request(true);
  gdv::ResetEvent event;
  event.cycle = 14;
  event.asserted = true;
  d.model.on_reset(event);
  event.cycle = 20;
  event.asserted = false;
  d.model.on_reset(event);
  d.at(20);
  if (request_seen_low) d.request(false);
  d.at(23);
  d.drain_read(GDV_DRAIN_REG_COUNT, 0);
  d.at(25);
  d.reg_read(0, 0x000, 0x47440100);
  d.at(30);
  d.drain_read(GDV_DRAIN_REG_STATE, 0);
  d.at(32);
  d.end();
}

// a persistent write lost with SLVERR and the error record of its flush, then a clean drain whose log must show
// the group's last error and its pending error
void drain_after_error(Driver& d, uint32_t errors_word) {
  map_window(d);
  setup_group(d);
  write_64(d, pattern(64, 5), Resp::slverr);
  d.reg_write(0, 0x010, (1u << 16) | 0x07);
  d.tick(3);
  d.record(0, kRecordAddr, 1, 0x07, 1, 2);
  d.message(0, kMessageAddr, 0x55);
  const uint64_t c = d.cycle;
  d.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_LOG_EN);
  d.at(c + 2);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(c + 3);
  d.request(true);
  d.at(c + 6);
  d.ack(true);
  const std::array<uint8_t, 128> log =
      drain_log({GDV_DRAIN_LOG_SIGNATURE, 0, 1,
                 GDV_DRAIN_LOG_FLAG_CAUSE_START | GDV_DRAIN_LOG_FLAG_CLEAN |
                     ((errors_word >> 16) == 0 ? GDV_DRAIN_LOG_FLAG_PROTECTED : 0),
                 3, 3, errors_word},
                {0, (1u << 16) | 1});
  d.at(c + 26);
  d.log_aw(1, 0);
  d.log_w(log, 0);
  d.at(c + 27);
  d.log_w(log, 1);
  d.at(c + 30);
  d.log_b(1);
  d.at(c + 31);
  d.done(true);
  d.at(c + 33);
  d.end();
}

// the first drain's log times out before its AW and W are taken, so the second drain's burst waits for them
void log_behind_earlier(Driver& d, uint64_t second_aw) {
  d.at(10);
  d.drain_write(GDV_DRAIN_REG_LOG_LIMIT, 4);
  d.at(12);
  d.drain_write(GDV_DRAIN_REG_CTRL, GDV_DRAIN_CTRL_LOG_EN);
  d.at(14);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(15);
  d.request(true);
  d.at(18);
  d.ack(true);

  // LOG from 38 expires at 42 with nothing taken, DONE from 43
  d.at(43);
  d.done(true);
  d.at(45);
  d.drain_read(GDV_DRAIN_REG_STATUS, GDV_DRAIN_STATUS_LOG_TIMEOUT | GDV_DRAIN_STATUS_DONE);
  d.at(46);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE);
  d.at(47);
  d.request(false);
  d.done(false);
  d.at(48);
  d.ack(false);
  d.at(49);
  d.drain_write(GDV_DRAIN_REG_LOG_LIMIT, 0x100000);
  d.at(50);
  d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_START);
  d.at(51);
  d.request(true);
  d.at(54);
  d.ack(true);

  // LOG from 74; the first burst is taken at 76 and 77, so the second is offered from 78
  const uint32_t flags = GDV_DRAIN_LOG_FLAG_CAUSE_START | GDV_DRAIN_LOG_FLAG_CLEAN | GDV_DRAIN_LOG_FLAG_PROTECTED;
  const std::array<uint8_t, 128> first = drain_log({GDV_DRAIN_LOG_SIGNATURE, 0, 1, flags, 3, 3});
  const std::array<uint8_t, 128> second = drain_log({GDV_DRAIN_LOG_SIGNATURE, 0, 2, flags, 3, 3});
  for (uint64_t cycle = 76; cycle <= 83; ++cycle) {
    d.at(cycle);
    if (cycle == 76) d.log_aw(1, 0);
    if (cycle == second_aw) d.log_aw(2, 0);
    if (cycle == 76) d.log_w(first, 0);
    if (cycle == 77) d.log_w(first, 1);
    if (cycle == 78) d.log_w(second, 0);
    if (cycle == 79) d.log_w(second, 1);
    if (cycle == 80) d.log_b(1);
    if (cycle == 82) d.log_b(2);
    if (cycle == 83) {
      d.done(true);
      d.ok(true);
    }
  }
  d.at(85);
  d.end();
}

struct Case {
  const char* name;
  bool expect_mismatch;
  std::function<void(Driver&)> body;
};

std::vector<Case> cases() {
  std::vector<Case> list;

  list.push_back({"apb window registers read back", false, [](Driver& d) {
                    map_window(d);
                    d.apb(0x1014, false, kAttrGroup1);
                    d.apb(0x1008, false, 20);
                    d.apb(0x1200, false, 1);
                    d.apb(0x0000, false, 0x47440100);
                    d.apb(0x0010, false, 1);
                  }});
  list.push_back({"apb unmapped address needs PSLVERR", true, [](Driver& d) { d.apb(0x3000, false, 0, false); }});
  list.push_back({"apb window write while enabled needs PSLVERR", true, [](Driver& d) {
                    map_window(d);
                    d.apb(0x1000, true, 0x5000, false);
                  }});
  list.push_back({"apb window write while enabled with PSLVERR", false, [](Driver& d) {
                    map_window(d);
                    d.apb(0x1000, true, 0x5000, true);
                    d.apb(0x1000, false, static_cast<uint32_t>(kWindowBase));
                  }});

  list.push_back({"write and read back through a window", false, [](Driver& d) {
                    map_window(d);
                    const std::vector<uint8_t> data = pattern(64, 0x10);
                    write_64(d, data);
                    d.host_ar(0, 4, kWindowBase + 0x1040, 1);
                    d.tick(3);
                    d.mem_ar(9, kWindowXlat + 0x1040, 0);
                    d.tick(4);
                    d.mem_r(9, data, true);
                    d.tick(2);
                    d.host_r(0, 4, slice(data, 0, 32), false);
                    d.tick();
                    d.host_r(0, 4, slice(data, 32, 32), true);
                    d.tick();
                    d.end();
                  }});
  list.push_back({"read returns stale data", true, [](Driver& d) {
                    map_window(d);
                    const std::vector<uint8_t> data = pattern(64, 0x10);
                    write_64(d, data);
                    const std::vector<uint8_t> old = pattern(64, 0x99);
                    d.host_ar(0, 4, kWindowBase + 0x1040, 1);
                    d.tick(3);
                    d.mem_ar(9, kWindowXlat + 0x1040, 0);
                    d.tick(4);
                    d.mem_r(9, old, true);
                    d.tick(2);
                    d.host_r(0, 4, slice(old, 0, 32), false);
                  }});
  list.push_back({"read passes an earlier write of its host", true, [](Driver& d) {
                    map_window(d);
                    const std::vector<uint8_t> data = pattern(64, 0x10);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.host_ar(0, 4, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, slice(data, 0, 32), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, slice(data, 32, 32), 0xFFFFFFFF, true);
                    d.tick(3);
                    const std::vector<uint8_t> old = pattern(64, 0x99);
                    d.mem_ar(9, kWindowXlat + 0x1040, 0);
                    d.tick(4);
                    d.mem_r(9, old, true);
                    d.tick(2);
                    d.host_r(0, 4, slice(old, 0, 32), false);
                  }});
  list.push_back({"later write may pass a read", false, [](Driver& d) {
                    map_window(d);
                    const std::vector<uint8_t> data = pattern(64, 0x10);
                    write_64(d, data);
                    const std::vector<uint8_t> later = pattern(64, 0x33);
                    d.host_ar(0, 4, kWindowBase + 0x1040, 1);
                    d.tick();
                    write_64(d, later);
                    d.mem_ar(9, kWindowXlat + 0x1040, 0);
                    d.tick(4);
                    d.mem_r(9, later, true);
                    d.tick(2);
                    d.host_r(0, 4, slice(later, 0, 32), false);
                    d.tick();
                    d.host_r(0, 4, slice(later, 32, 32), true);
                    d.end();
                  }});
  list.push_back({"memory write at the wrong address", true, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.mem_aw(0, kWindowXlat + 0x2040, 0, true);
                  }});
  list.push_back({"memory write before its last W beat", true, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.mem_aw(0, kWindowXlat + 0x1040, 0, true);
                  }});
  list.push_back({"unaligned 256-byte write splits in two", false, [](Driver& d) {
                    map_window(d);
                    const std::vector<uint8_t> data = pattern(256, 3);
                    d.host_aw(0, 1, kWindowBase + 0x10C0, 7);
                    d.tick();
                    for (int beat = 0; beat < 8; ++beat) {
                      d.host_w(0, slice(data, beat * 32, 32), 0xFFFFFFFF, beat == 7);
                      d.tick();
                    }
                    d.host_b(0, 1);
                    d.mem_aw(0, kWindowXlat + 0x10C0, 0, true);
                    d.tick();
                    d.mem_w(slice(data, 0, 64), ~uint64_t{0}, true);
                    d.mem_aw(0, kWindowXlat + 0x1100, 2, true);
                    d.tick();
                    for (int row = 0; row < 3; ++row) {
                      d.mem_w(slice(data, 64 + row * 64, 64), ~uint64_t{0}, row == 2);
                      d.tick();
                    }
                    d.mem_b(0);
                    d.mem_b(0);
                    d.tick();
                    d.end();
                  }});

  list.push_back({"flush record and message", false, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    write_64(d, pattern(64, 5));
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x2A, 1, 1);
                    d.message(0, kMessageAddr, 0x55);
                    d.reg_read(0, 0x130, 0x00010001);
                    d.end();
                  }});
  list.push_back({"record before the covered write is durable", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x2A, 1, 1);
                  }});
  list.push_back({"record with error status for a clean epoch", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    write_64(d, pattern(64, 5));
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x2A, 1, 2);
                  }});
  list.push_back({"flush never recorded", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.tick(30);
                    d.end();
                  }});
  list.push_back({"message without an event", true, [](Driver& d) {
                    setup_group(d);
                    d.message(0, kMessageAddr, 0x55);
                  }});
  list.push_back({"two flushes coalesced with GRP_COALESCE 0", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.reg_write(0, 0x010, (1u << 16) | 0x01);
                    d.reg_write(0, 0x010, (1u << 16) | 0x02);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x02, 2, 1);
                  }});
  list.push_back({"two flushes coalesced with GRP_COALESCE 50", false, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.reg_write(0, 0x128, 50);
                    d.reg_write(0, 0x010, (1u << 16) | 0x01);
                    d.reg_write(0, 0x010, (1u << 16) | 0x02);
                    d.tick(50);
                    d.record(0, kRecordAddr, 1, 0x02, 2, 1);
                    d.message(0, kMessageAddr, 0x55);
                    d.end();
                  }});

  list.push_back({"record after a full wrap of FLUSH_SYNCs", false, [](Driver& d) { sync_wrap(d); }});

  list.push_back({"memory error, FLUSH_SYNC error, clear, FLUSH_SYNC success", false, [](Driver& d) {
                    map_window(d);
                    write_64(d, pattern(64, 5), Resp::slverr);
                    d.reg_read(0, 0x024, 0x00020001);
                    d.reg_read(0, 0x12C, 1);
                    d.reg_write(0, 0x12C, 1);
                    d.tick(4);
                    d.reg_read(0, 0x024, 0x00010002);
                    d.reg_read(0, 0x12C, 0);
                    d.end();
                  }});
  list.push_back({"FLUSH_SYNC reports success after a memory error", true, [](Driver& d) {
                    map_window(d);
                    write_64(d, pattern(64, 5), Resp::slverr);
                    d.reg_read(0, 0x024, 0x00010001);
                  }});
  list.push_back({"GRP_ERR stays set for a flush requested before the clear", false, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    write_64(d, pattern(64, 5), Resp::slverr);
                    // flush 1 covers the failed write, flush 2 is empty and requested before the clear
                    d.reg_write(0, 0x010, (1u << 16) | 0x01);
                    d.reg_write(0, 0x010, (1u << 16) | 0x02);
                    d.reg_write(0, 0x12C, 1);
                    d.reg_write(0, 0x010, (1u << 16) | 0x03);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x01, 1, 2);
                    d.message(0, kMessageAddr, 0x55);
                    d.record(0, kRecordAddr, 1, 0x02, 2, 2);
                    d.message(0, kMessageAddr, 0x55);
                    d.record(0, kRecordAddr, 1, 0x03, 3, 1);
                    d.message(0, kMessageAddr, 0x55);
                    d.end();
                  }});
  list.push_back({"flush requested before the clear reports success", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    write_64(d, pattern(64, 5), Resp::slverr);
                    d.reg_write(0, 0x010, (1u << 16) | 0x01);
                    d.reg_write(0, 0x010, (1u << 16) | 0x02);
                    d.reg_write(0, 0x12C, 1);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x01, 1, 2);
                    d.message(0, kMessageAddr, 0x55);
                    d.record(0, kRecordAddr, 1, 0x02, 2, 1);
                  }});

  list.push_back({"second clear with a later sequence is ignored", false,
                  [](Driver& d) { ignored_clear(d, 2); }});
  list.push_back({"flush after an ignored clear reports success", true, [](Driver& d) { ignored_clear(d, 1); }});
  list.push_back({"pending clear applied once the ring drains", false, [](Driver& d) { clear_on_drain(d, 0); }});
  list.push_back({"GRP_ERR still set after the ring drained", true, [](Driver& d) { clear_on_drain(d, 1); }});

  list.push_back({"window miss faults and is queued", false, [](Driver& d) {
                    map_window(d);
                    const uint64_t addr = kWindowBase + 0x200000;
                    d.host_aw(0, 7, addr, 0);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 7, Resp::slverr);
                    d.tick(3);
                    d.reg_read(0, 0x514, 1);
                    d.reg_read(0, 0x500, static_cast<uint32_t>(addr));
                    d.reg_read(0, 0x504, static_cast<uint32_t>(addr >> 32));
                    d.reg_read(0, 0x508, 7 | 0u << 8 | 2u << 16 | 1u << 19 | 1u << 20 | 5u << 24 | 1u << 28);
                    d.reg_read(0, 0x900, 1u << 5);
                    d.reg_write(0, 0x510, 1);
                    d.reg_read(0, 0x514, 0);
                    d.apb(0x1210, false, 1);
                    d.end();
                  }});
  list.push_back({"window miss answered OKAY", true, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 7, kWindowBase + 0x200000, 0);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 7, Resp::okay);
                  }});
  list.push_back({"write without permission faults", false, [](Driver& d) {
                    map_window(d, kAttrGroup1 & ~2u);
                    d.host_aw(0, 7, kWindowBase + 0x40, 0);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 7, Resp::slverr);
                    d.tick(3);
                    d.reg_read(0, 0x508, 7 | 2u << 16 | 1u << 19 | 2u << 20 | 5u << 24 | 1u << 28);
                    d.end();
                  }});

  list.push_back({"scratchpad and doorbell seen by a peer", false, [](Driver& d) {
                    d.reg_write(1, 0x40C, 0x1234);
                    d.reg_read(1, 0x000, 0x47440100);
                    d.reg_read(2, 0x40C, 0x1234);
                    d.reg_write(0, 0x328, 0x05);
                    d.reg_read(0, 0x004, 0);
                    d.reg_read(2, 0x300, 0x05);
                    d.reg_write(2, 0x304, 0x01);
                    d.reg_read(2, 0x300, 0x04);
                    d.apb(0x010C, false, 0x1234);
                    d.end();
                  }});
  list.push_back({"peer reads a scratchpad that was surely written", true, [](Driver& d) {
                    d.reg_write(1, 0x40C, 0x1234);
                    d.reg_read(1, 0x000, 0x47440100);
                    d.reg_read(2, 0x40C, 0x0);
                  }});
  list.push_back({"doorbell rings before the ringer's earlier write retired", true, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3);
                    d.reg_write(0, 0x328, 0x01);
                    d.reg_read(2, 0x300, 0x01);
                  }});

  list.push_back({"link down in mid-burst drops the write", false, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.link(0, false);
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3, Resp::slverr);
                    d.tick(10);
                    d.link(0, true);
                    d.tick(2);
                    d.reg_read(0, 0x024, 0x00020001);
                    d.end();
                  }});
  list.push_back({"flush pending at a link-down stays silent", false, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.link(0, false);
                    std::vector<uint8_t> row = pattern(32, 1);
                    const std::vector<uint8_t> second = pattern(32, 2);
                    row.insert(row.end(), second.begin(), second.end());
                    d.mem_aw(0, kWindowXlat + 0x1040, 0, true);
                    d.tick();
                    d.mem_w(row, ~uint64_t{0}, true);
                    d.tick(3);
                    d.mem_b(0);
                    d.tick(20);
                    d.link(0, true);
                    d.tick(2);
                    d.reg_read(0, 0x120, 0);
                    d.reg_read(0, 0x80C + 0x10, 1);
                    setup_group(d);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2B);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x2B, 2, 1);
                    d.message(0, kMessageAddr, 0x55);
                    d.reg_read(0, 0x130, 0x00020002);
                    d.end();
                  }});
  list.push_back({"record for a flush that completed after the link fell", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.link(0, false);
                    std::vector<uint8_t> row = pattern(32, 1);
                    const std::vector<uint8_t> second = pattern(32, 2);
                    row.insert(row.end(), second.begin(), second.end());
                    d.mem_aw(0, kWindowXlat + 0x1040, 0, true);
                    d.tick();
                    d.mem_w(row, ~uint64_t{0}, true);
                    d.tick(3);
                    d.mem_b(0);
                    d.tick(20);
                    d.link(0, true);
                    d.tick(2);
                    d.record(0, kRecordAddr, 1, 0x2A, 1, 1);
                  }});
  list.push_back({"dropped write still reaches memory", true, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.link(0, false);
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.mem_aw(0, kWindowXlat + 0x1040, 0, true);
                  }});
  list.push_back({"masked group vector sets its PBA bit until unmasked", false, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.reg_write(0, 0x81C, 1);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x2A, 1, 1);
                    d.tick(5);
                    d.reg_read(0, 0x900, 0x2);
                    d.reg_write(0, 0x81C, 0);
                    d.tick(3);
                    d.message(0, kMessageAddr, 0x55);
                    d.end();
                  }});
  list.push_back({"unmasked group vector never sends its message", true, [](Driver& d) {
                    map_window(d);
                    setup_group(d);
                    d.reg_write(0, 0x010, (1u << 16) | 0x2A);
                    d.tick(3);
                    d.record(0, kRecordAddr, 1, 0x2A, 1, 1);
                    d.tick(30);
                    d.end();
                  }});

  list.push_back({"window stays busy until its write retires", false, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3);
                    d.apb(0x1208, true, 1);
                    d.apb(0x120C, false, 1);
                    d.apb(0x1000, true, 0x7000, true);
                    std::vector<uint8_t> row = pattern(32, 1);
                    const std::vector<uint8_t> second = pattern(32, 2);
                    row.insert(row.end(), second.begin(), second.end());
                    d.mem_aw(0, kWindowXlat + 0x1040, 0, true);
                    d.tick();
                    d.mem_w(row, ~uint64_t{0}, true);
                    d.tick(3);
                    d.mem_b(0);
                    d.tick(12);
                    d.apb(0x120C, false, 0);
                    d.apb(0x1000, true, 0x7000, false);
                    d.apb(0x1000, false, 0x7000);
                    d.end();
                  }});
  list.push_back({"WIN_BUSY clear with a write in flight", true, [](Driver& d) {
                    map_window(d);
                    d.host_aw(0, 3, kWindowBase + 0x1040, 1);
                    d.tick();
                    d.host_w(0, pattern(32, 1), 0xFFFFFFFF, false);
                    d.tick();
                    d.host_w(0, pattern(32, 2), 0xFFFFFFFF, true);
                    d.tick();
                    d.host_b(0, 3);
                    d.tick();
                    d.apb(0x1208, true, 1);
                    d.apb(0x120C, false, 0);
                  }});

  list.push_back({"read held in the lookup misses a window disabled meanwhile", false,
                  [](Driver& d) { late_lookup_read(d, true); }});
  list.push_back({"read refused with its window enabled throughout", true,
                  [](Driver& d) { late_lookup_read(d, false); }});
  list.push_back({"R beat presented at the link fall keeps its data", false,
                  [](Driver& d) { read_across_fall(d, false); }});
  list.push_back({"two R beats with data after the link fall", true, [](Driver& d) { read_across_fall(d, true); }});
  list.push_back({"memory read issued for a read answered at the link-down", false, [](Driver& d) {
                    map_window(d);
                    d.host_ar(0, 4, kWindowBase + 0x1040, 1);
                    d.tick(3);
                    d.link(0, false);
                    d.tick();
                    d.host_r(0, 4, std::vector<uint8_t>(32, 0), false, Resp::slverr);
                    d.tick();
                    d.host_r(0, 4, std::vector<uint8_t>(32, 0), true, Resp::slverr);
                    d.tick();
                    d.mem_ar(9, kWindowXlat + 0x1040, 0);
                    d.tick(4);
                    d.mem_r(9, pattern(64, 0x44), true);
                    d.tick(4);
                    d.link(0, true);
                    d.tick(2);
                    d.end();
                  }});
  list.push_back({"host error wins over OUT_SET_EN in the same cycle", false,
                  [](Driver& d) { out_fault_against_enable(d, 0, 0); }});
  list.push_back({"OUT_SET_EN after a host error is lost", true, [](Driver& d) { out_fault_against_enable(d, 1, 0); }});
  list.push_back({"firmware AW and AR refused in one cycle", false, [](Driver& d) {
                    d.model.on_fw_ar(d.address(-1, 6, 0x60000080, 0, 5, 0, d.scratch));
                    d.fw_aw(5, 0x50000040, 0);
                    d.tick();
                    d.fw_w(pattern(32, 4), true);
                    d.tick();
                    d.fw_b(5, Resp::slverr);
                    d.apb(0x0024, false, 0x50000040);
                  }});

  list.push_back({"firmware write through an outbound window", false, [](Driver& d) {
                    d.apb(0x2000 + 0x20 * 8, true, 0x40000000);
                    d.apb(0x2008 + 0x20 * 8, true, 16);
                    d.apb(0x200C + 0x20 * 8, true, 0);
                    d.apb(0x2010 + 0x20 * 8, true, 0x9);
                    d.apb(0x2414, true, 1);
                    d.fw_aw(3, 0x40000100, 0);
                    d.tick();
                    d.fw_w(pattern(32, 4), true);
                    d.tick();
                    d.model.on_host_out_aw(d.address(1, 3, 0x900000100ull, 0, 5, 0, d.scratch));
                    d.tick();
                    gdv::WideWEvent beat;
                    beat.cycle = d.cycle;
                    beat.host = 1;
                    const std::vector<uint8_t> bytes = pattern(32, 4);
                    for (int byte = 0; byte < 32; ++byte) beat.data[byte] = bytes[byte];
                    beat.strb = 0xFFFFFFFF;
                    beat.last = true;
                    d.model.on_host_out_w(beat);
                    d.tick(3);
                    d.out_b(1, 3, Resp::slverr);
                    d.tick();
                    d.fw_b(3, Resp::slverr);
                    d.tick(10);
                    d.apb(0x2410, false, 0);
                    d.apb(0x241C, false, 1);
                    d.end();
                  }});
  list.push_back({"firmware access that misses every window", false, [](Driver& d) {
                    d.fw_aw(5, 0x50000040, 0);
                    d.tick();
                    d.fw_w(pattern(32, 4), true);
                    d.tick();
                    d.fw_b(5, Resp::slverr);
                    d.apb(0x0020, false, 1);
                    d.apb(0x0024, false, 0x50000040);
                    d.end();
                  }});
  list.push_back({"firmware miss answered OKAY", true, [](Driver& d) {
                    d.fw_aw(5, 0x50000040, 0);
                    d.tick();
                    d.fw_w(pattern(32, 4), true);
                    d.tick();
                    d.fw_b(5, Resp::okay);
                  }});

  list.push_back({"drain of an idle bridge with its exact log", false,
                  [](Driver& d) { idle_drain(d, 3, Resp::okay, true); }});
  list.push_back({"drain log with a wrong acknowledge time", true,
                  [](Driver& d) { idle_drain(d, 4, Resp::okay, true); }});
  list.push_back({"drain log written with SLVERR sets LOG_ERR and lowers drain_ok", false,
                  [](Driver& d) { idle_drain(d, 3, Resp::slverr, false); }});
  list.push_back({"drain_ok high after a log error", true, [](Driver& d) { idle_drain(d, 3, Resp::slverr, true); }});
  list.push_back({"drain timeout with a write waiting for its W beats", false,
                  [](Driver& d) { timeout_drain(d, GDV_DRAIN_LOG_BUSY(0)); }});
  list.push_back({"drain timeout logs neither trackers nor busy for the waiting write", true,
                  [](Driver& d) { timeout_drain(d, 0); }});
  list.push_back({"power-fail drain, configuration write in the trigger cycle and refused RELEASE", false,
                  [](Driver& d) { power_drain(d, true); }});
  list.push_back({"configuration write accepted in the trigger cycle", true,
                  [](Driver& d) { power_drain(d, false); }});
  list.push_back({"warning shorter than DRAIN_FILTER is a glitch", false, [](Driver& d) { glitch(d, false); }});
  list.push_back({"glitch starts a drain", true, [](Driver& d) { glitch(d, true); }});
  list.push_back({"host AW in the cycle the request rises is drained", false, [](Driver& d) {
                    drain_with_write(d, 37, 0);
                    d.at(62);
                    d.drain_write(GDV_DRAIN_REG_CMD, GDV_DRAIN_CMD_RELEASE);
                    d.at(63);
                    d.request(false);
                    d.done(false);
                    d.ok(false);
                    d.at(64);
                    d.ack(false);
                    d.at(66);
                    d.drain_read(GDV_DRAIN_REG_ACK_TIME, 12);
                    d.end();
                  }});
  list.push_back({"acknowledge before the memory B of a write accepted at the request", true,
                  [](Driver& d) { drain_with_write(d, 34, 0); }});
  list.push_back({"host AR one cycle after the drain point", true, [](Driver& d) { drain_with_write(d, 37, 27); }});
  list.push_back({"host AR at the drain point", true, [](Driver& d) { drain_with_write(d, 37, 26); }});
  list.push_back({"drain log shows the group's last error and pending error", false, [](Driver& d) {
                    drain_after_error(d, GDV_DRAIN_LOG_LAST_ERROR(0, 1) | GDV_DRAIN_LOG_ERROR_PENDING(0, 1));
                  }});
  list.push_back({"drain log without the pending error of a lost write", true,
                  [](Driver& d) { drain_after_error(d, GDV_DRAIN_LOG_LAST_ERROR(0, 1)); }});
  list.push_back({"log burst offered after the earlier burst's AW and W", false,
                  [](Driver& d) { log_behind_earlier(d, 78); }});
  list.push_back({"log AW before the earlier burst's last W", true, [](Driver& d) { log_behind_earlier(d, 77); }});
  list.push_back({"reset in the middle of a drain", false, [](Driver& d) { reset_in_drain(d, true); }});
  list.push_back({"request still high after a reset", true, [](Driver& d) { reset_in_drain(d, false); }});

  list.push_back({"transfer accepted in reset", true, [](Driver& d) {
                    gdv::ResetEvent event;
                    event.cycle = d.cycle;
                    event.asserted = true;
                    d.model.on_reset(event);
                    event.cycle = d.cycle + 5;
                    event.asserted = false;
                    d.model.on_reset(event);
                    d.tick(5);
                    d.host_ar(0, 1, 0x000, 0, 0);
                  }});
  return list;
}

}  // namespace

int main() {
  int failures = 0;
  for (const Case& test : cases()) {
    Driver driver;
    test.body(driver);
    const bool mismatch = driver.model.mismatch_count() != 0;
    const bool pass = mismatch == test.expect_mismatch;
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", test.name);
    if (!pass) {
      ++failures;
      for (const std::string& error : driver.model.errors()) std::printf("    %s\n", error.c_str());
    } else if (mismatch) {
      std::printf("    caught: %s\n", driver.model.first_error().c_str());
    }
  }
  std::printf(failures ? "TEST FAILED: %d cases\n" : "TEST PASSED\n", failures);
  return failures ? 1 : 0;
}
