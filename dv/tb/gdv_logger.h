#pragma once

#include <cstdio>

#include "gdv_events.h"

namespace gdv {

// one line per handshake, for debugging a failing seed
class Logger : public Observer {
 public:
  void on_reset(const ResetEvent& event) override {
    std::printf("%8llu reset %s\n", cycle(event.cycle), event.asserted ? "asserted" : "released");
  }
  void on_link(const LinkEvent& event) override {
    std::printf("%8llu link host%d %s\n", cycle(event.cycle), event.host, event.up ? "up" : "down");
  }
  void on_apb(const ApbEvent& event) override {
    std::printf("%8llu apb %s %04x data %08x%s\n", cycle(event.cycle), event.write ? "write" : "read", event.addr,
                event.write ? event.wdata : event.rdata, event.slverr ? " PSLVERR" : "");
  }
  void on_host_in_aw(const AddrEvent& event) override { address("hin", "aw", event); }
  void on_host_in_ar(const AddrEvent& event) override { address("hin", "ar", event); }
  void on_host_in_w(const WideWEvent& event) override { wide(event.cycle, "hin", event.host, "w", event.data.data(), event.strb, event.last, 0, 0); }
  void on_host_in_b(const BEvent& event) override { response("hin", event); }
  void on_host_in_r(const WideREvent& event) override {
    wide(event.cycle, "hin", event.host, "r", event.data.data(), 0, event.last, event.id, static_cast<int>(event.resp));
  }
  void on_host_out_aw(const AddrEvent& event) override { address("hout", "aw", event); }
  void on_host_out_ar(const AddrEvent& event) override { address("hout", "ar", event); }
  void on_host_out_w(const WideWEvent& event) override { wide(event.cycle, "hout", event.host, "w", event.data.data(), event.strb, event.last, 0, 0); }
  void on_host_out_b(const BEvent& event) override { response("hout", event); }
  void on_host_out_r(const WideREvent& event) override {
    wide(event.cycle, "hout", event.host, "r", event.data.data(), 0, event.last, event.id, static_cast<int>(event.resp));
  }
  void on_mem_aw(const AddrEvent& event) override { address("mem", "aw", event); }
  void on_mem_ar(const AddrEvent& event) override { address("mem", "ar", event); }
  void on_mem_w(const MemWEvent& event) override {
    std::printf("%8llu mem w strb %016llx last %d data %02x%02x%02x%02x..\n", cycle(event.cycle),
                static_cast<unsigned long long>(event.strb), event.last, event.data[3], event.data[2], event.data[1],
                event.data[0]);
  }
  void on_mem_b(const BEvent& event) override { response("mem", event); }
  void on_mem_r(const MemREvent& event) override {
    std::printf("%8llu mem r id %x resp %d last %d\n", cycle(event.cycle), event.id, static_cast<int>(event.resp),
                event.last);
  }
  void on_fw_aw(const AddrEvent& event) override { address("fw", "aw", event); }
  void on_fw_ar(const AddrEvent& event) override { address("fw", "ar", event); }
  void on_fw_b(const BEvent& event) override { response("fw", event); }
  void on_drain_apb(const ApbEvent& event) override {
    std::printf("%8llu drain apb %s %02x data %08x%s\n", cycle(event.cycle), event.write ? "write" : "read", event.addr,
                event.write ? event.wdata : event.rdata, event.slverr ? " PSLVERR" : "");
  }
  void on_power(const PowerEvent& event) override {
    std::printf("%8llu power %s\n", cycle(event.cycle), event.failing ? "failing" : "good");
  }
  void on_quiesce_req(const LevelEvent& event) override { level(event, "quiesce request"); }
  void on_quiesce_ack(const LevelEvent& event) override { level(event, "quiesce acknowledge"); }
  void on_log_aw(const AddrEvent& event) override { address("log", "aw", event); }
  void on_log_w(const MemWEvent& event) override {
    std::printf("%8llu log w strb %016llx last %d data %02x%02x%02x%02x..\n", cycle(event.cycle),
                static_cast<unsigned long long>(event.strb), event.last, event.data[3], event.data[2], event.data[1],
                event.data[0]);
  }
  void on_log_b(const BEvent& event) override { response("log", event); }
  void on_drain_done(const LevelEvent& event) override { level(event, "drain_done"); }
  void on_drain_ok(const LevelEvent& event) override { level(event, "drain_ok"); }
  void on_drain_irq(const LevelEvent& event) override { level(event, "drain_irq"); }
  void on_snapshot(const SnapshotEvent& event) override { std::printf("%8llu snapshot\n", cycle(event.cycle)); }

 private:
  static unsigned long long cycle(uint64_t value) { return static_cast<unsigned long long>(value); }

  void address(const char* port, const char* channel, const AddrEvent& event) {
    std::printf("%8llu %s%d %s id %x addr %llx len %d size %d burst %d user %d\n", cycle(event.cycle), port,
                event.host < 0 ? 0 : event.host, channel, event.id, static_cast<unsigned long long>(event.addr),
                event.len, event.size, event.burst, event.user);
  }
  void level(const LevelEvent& event, const char* name) {
    std::printf("%8llu %s %s\n", cycle(event.cycle), name, event.level ? "high" : "low");
  }
  void response(const char* port, const BEvent& event) {
    std::printf("%8llu %s%d b id %x resp %d\n", cycle(event.cycle), port, event.host < 0 ? 0 : event.host, event.id,
                static_cast<int>(event.resp));
  }
  void wide(uint64_t when, const char* port, int host, const char* channel, const uint8_t* data, uint32_t strb,
            bool last, uint32_t id, int resp) {
    std::printf("%8llu %s%d %s id %x strb %08x resp %d last %d data ", cycle(when), port, host < 0 ? 0 : host,
                channel, id, strb, resp, last);
    for (int byte = 15; byte >= 0; --byte) std::printf("%02x", data[byte]);
    std::printf("..\n");
  }
};

}  // namespace gdv
