#include "gdv_tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

constexpr int kApb = kHosts;

// cycles allowed for a register write to land once its B has been seen
constexpr uint64_t kLandCycles = 64;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string source_name(int source) { return source == kApb ? "APB" : "host " + std::to_string(source); }

bool quiet(Env& env, uint64_t timeout = 20000) {
  return env.run_until(
      [&] {
        for (int host = 0; host < kHosts; ++host) {
          if (!env.host[host]->idle()) return false;
        }
        return env.firmware_apb->idle();
      },
      timeout);
}

// one register write of a shot. A free write is issued in cycle `at` of the shot. A held write is queued behind a
// memory write of its host and `extras` scratch writes, and the B of that memory write is released in cycle `at`.
struct Part {
  int source = 0;
  bool held = false;
  int extras = 0;
  int at = 0;
  uint32_t addr = 0;
  uint32_t value = 0;
  OpPtr op;
  OpPtr memory_write;
  ApbOpPtr apb;
};

constexpr int kScratchSpad = 15;

class Shot {
 public:
  explicit Shot(Env& env) : env_(env) {
    held_.fill(false);
    env.fabric->b_latency_min = 8;
    env.fabric->b_latency_max = 16;
    env.fabric->hold_b = [this](const MemWrite& write) { return write.id < kHosts && held_[write.id]; };
  }
  ~Shot() { env_.fabric->hold_b = nullptr; }

  std::string fire(std::vector<Part>& parts);
  uint64_t base() const { return base_; }

 private:
  std::string measure_lead(int source);

  Env& env_;
  std::array<bool, kHosts> held_;
  uint64_t line_ = 0;
  uint64_t base_ = 0;
  // cycles from a fabric B to the B on the bridge's memory port, behind the mirroring engine
  int lead_ = -1;
};

// one held write released on a quiet port: the fabric's B and the bridge's B, so that later shots release the fabric
// that much earlier
std::string Shot::measure_lead(int source) {
  held_[source] = true;
  ++line_;
  OpPtr write = env_.host_write(source, 1, window_base(source, 0) + 64 * (line_ % 4096), std::vector<uint8_t>(64, 0));
  if (!quiet(env_)) return stuck(env_, "write ahead of the shots not answered");
  env_.run(kLandCycles);
  uint64_t fabric_b = 0;
  env_.fabric->on_b = [&](const MemWrite& done) { fabric_b = done.b_cycle; };
  held_[source] = false;
  const bool answered =
      env_.run_until([&] { return env_.scoreboard.host_write_b_cycle(source, write->record) != 0; }, 1000);
  env_.fabric->on_b = nullptr;
  if (!answered || fabric_b == 0) return stuck(env_, "memory B of the write ahead of the shots never came");
  lead_ = static_cast<int>(env_.scoreboard.host_write_b_cycle(source, write->record) - fabric_b);
  return {};
}

std::string Shot::fire(std::vector<Part>& parts) {
  if (!quiet(env_)) return stuck(env_, "ports busy before the shot");
  for (const Part& part : parts) {
    if (!part.held || lead_ >= 0) continue;
    const std::string error = measure_lead(part.source);
    if (!error.empty()) return error;
  }

  // held writes wait for the B of the memory write ahead of them
  for (Part& part : parts) {
    if (!part.held) continue;
    held_[part.source] = true;
    ++line_;
    const uint64_t addr = window_base(part.source, 0) + 64 * (line_ % 4096);
    part.memory_write = env_.host_write(part.source, 1, addr, std::vector<uint8_t>(64, uint8_t(line_)));
    for (int extra = 0; extra < part.extras; ++extra) {
      env_.reg_write(part.source, GDV_HREG_SPAD(kScratchSpad), 0x5E000000u | uint32_t(line_ << 4) | uint32_t(extra),
                     0x58);
    }
    part.op = env_.reg_write(part.source, part.addr, part.value, 0x50 + part.source);
  }
  if (!quiet(env_)) return stuck(env_, "held register writes not answered");
  env_.run(kLandCycles);

  // a held write's fabric B is released lead_ cycles ahead, so that the bridge sees it in cycle `at`
  const int lead = std::max(lead_, 0);
  int first = parts.front().at;
  int last = first;
  for (const Part& part : parts) {
    first = std::min(first, part.held ? part.at - lead : part.at);
    last = std::max(last, part.at);
  }
  base_ = env_.cycle() - first;
  for (int cycle = first; cycle <= last; ++cycle) {
    for (Part& part : parts) {
      if (part.held) {
        if (part.at - lead == cycle) held_[part.source] = false;
        continue;
      }
      if (part.at != cycle) continue;
      if (part.source == kApb) {
        part.apb = env_.apb(static_cast<uint16_t>(part.addr), true, part.value);
      } else {
        part.op = env_.reg_write(part.source, part.addr, part.value, 0x50 + part.source);
      }
    }
    env_.step();
  }
  if (!quiet(env_)) return stuck(env_, "shot not answered");

  for (const Part& part : parts) {
    const uint64_t due = base_ + part.at;
    if (part.apb && part.apb->slverr) return "APB write to " + hex(part.addr) + " got PSLVERR";
    if (part.op && part.op->bresp != Resp::okay) return source_name(part.source) + " register write got an error";

    // the offsets only mean something if every handshake fell in its planned cycle
    if (part.op && !part.held && part.op->accept_cycle != due) {
      return source_name(part.source) + " AW presented in cycle " + std::to_string(due) +
             " on an idle port was accepted in cycle " + std::to_string(part.op->accept_cycle);
    }
    if (part.held) {
      const uint64_t b_cycle = env_.scoreboard.host_write_b_cycle(part.source, part.memory_write->record);
      if (b_cycle != due) {
        return "memory B of " + source_name(part.source) + " released for cycle " + std::to_string(due) +
               " came in cycle " + std::to_string(b_cycle);
      }
    }
  }
  env_.run(kLandCycles);
  return env_.error();
}

// scratchpad value as every host and APB read it, which must agree
std::string read_spad(Env& env, int spad, uint32_t& value) {
  std::array<OpPtr, kHosts> reads;
  for (int host = 0; host < kHosts; ++host) reads[host] = env.reg_read(host, GDV_HREG_SPAD(spad), 0x60 + host);
  for (const OpPtr& read : reads) {
    if (!env.wait_op(read)) return env.error();
  }
  value = env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(spad)));
  if (!env.error().empty()) return env.error();
  for (int host = 0; host < kHosts; ++host) {
    const uint32_t seen = Env::read_word(reads[host]);
    if (seen != value) {
      return "SPAD[" + std::to_string(spad) + "] reads " + hex(seen) + " on host " + std::to_string(host) + " and " +
             hex(value) + " over APB";
    }
  }
  return {};
}

uint32_t spad_value(int step, int spad, int source) {
  return 0x50000000u | (uint32_t(step & 0xFFFF) << 12) | (uint32_t(spad) << 4) | uint32_t(source);
}

int spad_of(const Part& part) {
  const uint32_t first = part.source == kApb ? GDV_AREG_SPAD(0) : GDV_HREG_SPAD(0);
  return static_cast<int>((part.addr - first) / 4);
}

Part spad_part(int source, int spad, int step, int at, bool held = false, int extras = 0) {
  Part part;
  part.source = source;
  part.held = held;
  part.extras = extras;
  part.at = at;
  part.addr = source == kApb ? GDV_AREG_SPAD(spad) : GDV_HREG_SPAD(spad);
  part.value = spad_value(step, spad, source);
  return part;
}

// fires the parts on cleared scratchpads and returns the source whose value each one holds
std::string spad_shot(Env& env, Shot& shot, std::vector<Part>& parts, int step, std::map<int, int>& winners) {
  winners.clear();
  for (const Part& part : parts) winners[spad_of(part)] = -1;
  for (const auto& entry : winners) env.apb_write(static_cast<uint16_t>(GDV_AREG_SPAD(entry.first)), 0);
  std::string error = env.error();
  if (error.empty()) error = shot.fire(parts);
  for (auto& entry : winners) {
    uint32_t value = 0;
    if (error.empty()) error = read_spad(env, entry.first, value);
    if (!error.empty()) return error;
    const int source = static_cast<int>(value & 0xF);
    if (source > kApb || value != spad_value(step, entry.first, source)) {
      return "SPAD[" + std::to_string(entry.first) + "] reads " + hex(value) + ", which no write of the step carried";
    }
    entry.second = source;
  }
  return {};
}

// scratchpad rule: the write that lands last wins, and writes that land in one cycle are applied in the order
// host 0, 1, 2, 3, APB. `land` gives each part's landing cycle on APB's scale.
int last_lander(const std::vector<Part>& parts, const std::vector<int>& land, int spad) {
  int winner = -1;
  long best = 0;
  for (size_t index = 0; index < parts.size(); ++index) {
    if (spad_of(parts[index]) != spad) continue;
    const long key = land[index] * 8L + parts[index].source;
    if (winner < 0 || key > best) {
      winner = parts[index].source;
      best = key;
    }
  }
  return winner;
}

// the first APB offset in [low, high] from which APB wins over the part alone, with a single switch
std::string crossing(Env& env, Shot& shot, Part part, int low, int high, int& step, int& result) {
  std::string pattern;
  result = high + 1;
  for (int offset = low; offset <= high; ++offset, ++step) {
    part.value = spad_value(step, spad_of(part), part.source);
    std::vector<Part> parts = {part, spad_part(kApb, spad_of(part), step, offset)};
    std::map<int, int> winners;
    const std::string error = spad_shot(env, shot, parts, step, winners);
    if (!error.empty()) return "APB at " + std::to_string(offset) + ": " + error;
    const bool apb = winners.begin()->second == kApb;
    pattern += apb ? 'A' : 'H';
    if (apb && result > high) result = offset;
    if (!apb && result <= high) {
      return source_name(part.source) + " against APB at offsets " + std::to_string(low) + " to " +
             std::to_string(offset) + " wins as " + pattern + ", which no fixed latency gives";
    }
  }
  if (result == low || result > high) {
    return source_name(part.source) + " against APB at offsets " + std::to_string(low) + " to " + std::to_string(high) +
           " wins as " + pattern + ", so the sweep misses the cycle it lands in";
  }
  return {};
}

// landing of free and held scratchpad writes on APB's scale, the yardstick for the other register tests
struct Landing {
  int free = 0;
  std::array<int, 3> held{};
};

std::string measure_landing(Env& env, Shot& shot, int& step, Landing& landing, TestRun& run) {
  std::string error = crossing(env, shot, spad_part(3, 5, step, 0), -4, 16, step, landing.free);
  if (!error.empty()) return "free write: " + error;
  for (int extras = 0; extras < 3; ++extras) {
    error = crossing(env, shot, spad_part(0, 5, step, 0, true, extras), -4, 16, step, landing.held[extras]);
    if (!error.empty()) return "held write behind " + std::to_string(extras) + " scratch writes: " + error;
  }
  run.figures.push_back("APB crossing of a free write " + std::to_string(landing.free) +
                        ", of held writes behind 0, 1, 2 scratch writes " + std::to_string(landing.held[0]) + ", " +
                        std::to_string(landing.held[1]) + ", " + std::to_string(landing.held[2]));
  if (!(landing.held[0] < landing.held[1] && landing.held[1] < landing.held[2]))
    return "held writes behind more scratch writes do not land later, so B releases cannot line writes up";
  return {};
}

std::string test_spad_same_cycle(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  if (!env.error().empty()) return env.error();
  Shot shot(env);
  int step = 1;

  // four hosts in one cycle on idle ports, APB swept across them
  {
    const int low = -8;
    const int high = 24;
    std::string pattern;
    int crossing_offset = high + 1;
    for (int offset = low; offset <= high; ++offset, ++step) {
      std::vector<Part> parts;
      for (int host = 0; host < kHosts; ++host) parts.push_back(spad_part(host, 3, step, 0));
      parts.push_back(spad_part(kApb, 3, step, offset));
      std::map<int, int> winners;
      const std::string error = spad_shot(env, shot, parts, step, winners);
      if (!error.empty()) return "four hosts with APB at " + std::to_string(offset) + ": " + error;
      const int winner = winners[3];
      pattern += winner == kApb ? 'A' : char('0' + winner);
      if (winner == kApb && crossing_offset > high) crossing_offset = offset;
      if (winner != kApb && crossing_offset <= high)
        return "four hosts in one cycle with APB swept from " + std::to_string(low) + " win as " + pattern;
    }
    if (crossing_offset == low || crossing_offset > high)
      return "four hosts in one cycle with APB swept from " + std::to_string(low) + " to " + std::to_string(high) +
             " win as " + pattern + ", so APB never meets the last host write";
    run.figures.push_back("four hosts in one cycle, APB from " + std::to_string(low) + ": " + pattern);
  }

  Landing landing;
  std::string error = measure_landing(env, shot, step, landing, run);
  if (!error.empty()) return error;
  const int free_crossing = landing.free;
  const std::array<int, 3>& held_crossing = landing.held;

  // the ordering point passes one request per cycle and the memory port one B, so four writes can only land
  // together if three held hosts are released in consecutive cycles with 2, 1 and 0 scratch writes ahead of
  // their write, and the fourth host issues freely.
  const int meet = held_crossing[2];
  auto line_up = [&](const std::array<int, kHosts>& roles, const std::array<int, kHosts>& spads, int at_step) {
    std::vector<Part> parts;
    parts.push_back(spad_part(roles[0], spads[roles[0]], at_step, meet - free_crossing));
    for (int extras = 2; extras >= 0; --extras) {
      const int host = roles[3 - extras];
      parts.push_back(spad_part(host, spads[host], at_step, meet - held_crossing[extras], true, extras));
    }
    return parts;
  };
  const std::array<std::array<int, kHosts>, 3> role_sets = {{{3, 0, 1, 2}, {0, 3, 2, 1}, {1, 2, 0, 3}}};
  const std::array<int, kHosts> one_spad = {3, 3, 3, 3};
  bool reported = false;
  for (const auto& roles : role_sets) {
    std::string label = "free host " + std::to_string(roles[0]) + ", held hosts " + std::to_string(roles[1]) + ", " +
                        std::to_string(roles[2]) + ", " + std::to_string(roles[3]);

    // each part alone lands exactly with APB at the meeting offset
    for (size_t index = 0; index < kHosts; ++index) {
      for (int offset = meet - 1; offset <= meet; ++offset, ++step) {
        std::vector<Part> parts = line_up(roles, one_spad, step);
        std::vector<Part> alone = {parts[index], spad_part(kApb, 3, step, offset)};
        std::map<int, int> winners;
        error = spad_shot(env, shot, alone, step, winners);
        if (!error.empty()) return label + ": " + error;
        const int expected = offset == meet ? kApb : parts[index].source;
        if (winners[3] != expected) {
          return label + ": " + source_name(parts[index].source) + " alone against APB at " + std::to_string(offset) +
                 " leaves " + source_name(winners[3]) + "'s value, expected " + source_name(expected) +
                 "'s, so it does not land in the meeting cycle";
        }
      }
    }

    // all four, APB before, in and after the meeting cycle, and no APB
    for (int offset = meet - 2; offset <= meet + 3; ++offset, ++step) {
      std::vector<Part> parts = line_up(roles, one_spad, step);
      const bool with_apb = offset <= meet + 2;
      if (with_apb) parts.push_back(spad_part(kApb, 3, step, offset));
      std::vector<int> land(parts.size(), meet);
      if (with_apb) land.back() = offset;
      std::map<int, int> winners;
      error = spad_shot(env, shot, parts, step, winners);
      const std::string where = label + (with_apb ? ", APB at " + std::to_string(offset) : ", no APB");
      if (!error.empty()) return where + ": " + error;
      const int expected = last_lander(parts, land, 3);
      if (winners[3] != expected)
        return where + ": SPAD[3] holds " + source_name(winners[3]) + "'s value, expected " + source_name(expected) +
               "'s";
      if (with_apb && offset == meet && !reported) {
        run.figures.push_back("five sources land in one cycle with APB issued in cycle " +
                              std::to_string(shot.base() + offset) + " (" + label + ")");
        reported = true;
      }
    }
  }

  // several scratchpads in the meeting cycle
  {
    std::vector<Part> parts = line_up(role_sets[0], {8, 9, 10, 11}, step);
    parts.push_back(spad_part(kApb, 12, step, meet));
    std::map<int, int> winners;
    error = spad_shot(env, shot, parts, step, winners);
    if (!error.empty()) return "five scratchpads in one cycle: " + error;
    for (int spad = 8; spad <= 12; ++spad) {
      const int expected = spad == 12 ? kApb : spad - 8;
      if (winners[spad] != expected)
        return "five scratchpads in one cycle: SPAD[" + std::to_string(spad) + "] holds " + source_name(winners[spad]) +
               "'s value";
    }
    ++step;
  }
  for (int apb_spad : {10, 11}) {
    for (int offset = meet - 1; offset <= meet; ++offset, ++step) {
      std::vector<Part> parts = line_up(role_sets[1], {10, 10, 11, 11}, step);
      parts.push_back(spad_part(kApb, apb_spad, step, offset));
      std::vector<int> land(parts.size(), meet);
      land.back() = offset;
      std::map<int, int> winners;
      error = spad_shot(env, shot, parts, step, winners);
      const std::string where = "two pairs on SPAD[10] and SPAD[11], APB on SPAD[" + std::to_string(apb_spad) +
                                "] at " + std::to_string(offset);
      if (!error.empty()) return where + ": " + error;
      for (int spad : {10, 11}) {
        const int expected = last_lander(parts, land, spad);
        if (winners[spad] != expected)
          return where + ": SPAD[" + std::to_string(spad) + "] holds " + source_name(winners[spad]) +
                 "'s value, expected " + source_name(expected) + "'s";
      }
    }
  }
  return finish(env);
}
constexpr int kOwner = 1;

Part db_part(int host, bool clear, uint32_t bits, int at, bool held = false, int extras = 0) {
  Part part;
  part.source = host;
  part.held = held;
  part.extras = extras;
  part.at = at;
  part.addr = clear ? GDV_HREG_DB_CLR : GDV_HREG_DB_SET(kOwner);
  part.value = bits;
  return part;
}

// bits of DB that a DB_SET part rings in the owner
uint32_t rung(const Part& part) {
  return part.addr == GDV_HREG_DB_SET(kOwner) ? (part.value & 0xFF) << GDV_DB_HOST_SHIFT(part.source) : 0;
}

// doorbell rule: per bit, the write that lands last wins, and a set wins over a clear in one cycle
uint32_t db_expected(const std::vector<Part>& parts, const std::vector<int>& land) {
  uint32_t value = 0;
  for (int bit = 0; bit < 32; ++bit) {
    int set_land = -1000;
    int clear_land = -1000;
    for (size_t index = 0; index < parts.size(); ++index) {
      if ((rung(parts[index]) >> bit) & 1) set_land = std::max(set_land, land[index]);
      if (parts[index].addr == GDV_HREG_DB_CLR && ((parts[index].value >> bit) & 1))
        clear_land = std::max(clear_land, land[index]);
    }
    if (set_land > -1000 && set_land >= clear_land) value |= 1u << bit;
  }
  return value;
}

int land_of(const Part& part, const Landing& landing) {
  return part.held ? part.at + landing.held[part.extras] : part.at + landing.free;
}

// fires the parts on a clear DB and checks DB, DB_MASK and the doorbell messages of the owner
std::string db_step(Env& env, Shot& shot, std::vector<Part> parts, const Landing& landing, uint32_t mask,
                    const std::string& label) {
  env.reg_write(kOwner, GDV_HREG_DB_CLR, 0xFFFFFFFFu);
  env.reg_write(kOwner, GDV_HREG_DB_MASK_SET, 0xFFFFFFFFu);
  OpPtr unmask = env.reg_write(kOwner, GDV_HREG_DB_MASK_CLR, ~mask);
  if (!env.wait_op(unmask)) return label + ": " + env.error();
  env.run(kLandCycles);
  const uint64_t before = env.scoreboard.messages(kOwner, GDV_VEC_DOORBELL);

  std::string error = shot.fire(parts);
  if (!error.empty()) return label + ": " + error;
  std::vector<int> land;
  uint32_t rang = 0;
  for (const Part& part : parts) {
    land.push_back(land_of(part, landing));
    rang |= rung(part);
  }
  const uint32_t expected = db_expected(parts, land);
  const uint32_t seen = env.reg_read_wait(kOwner, GDV_HREG_DB);
  if (!env.error().empty()) return label + ": " + env.error();
  if (seen != expected) return label + ": DB reads " + hex(seen) + ", expected " + hex(expected);
  const uint32_t mask_seen = env.reg_read_wait(kOwner, GDV_HREG_DB_MASK);
  if (mask_seen != mask && env.error().empty())
    return label + ": DB_MASK reads " + hex(mask_seen) + ", expected " + hex(mask);

  // a bit that becomes set while unmasked raises the vector, and unmasking a set bit raises it too
  env.run(200);
  uint64_t messages = env.scoreboard.messages(kOwner, GDV_VEC_DOORBELL) - before;
  const uint64_t due = (rang & ~mask) ? 1 : 0;
  if (messages != due) {
    return label + ": " + std::to_string(messages) + " doorbell messages while the bits " + hex(rang) +
           " were rung with DB_MASK " + hex(mask) + ", expected " + std::to_string(due);
  }
  env.reg_write(kOwner, GDV_HREG_DB_MASK_CLR, 0xFFFFFFFFu);
  env.run(200);
  messages = env.scoreboard.messages(kOwner, GDV_VEC_DOORBELL) - before - due;
  const uint64_t late = (expected & mask) ? 1 : 0;
  if (messages != late) {
    return label + ": " + std::to_string(messages) + " doorbell messages after unmasking DB " + hex(expected) +
           " under DB_MASK " + hex(mask) + ", expected " + std::to_string(late);
  }
  return env.error().empty() ? std::string() : label + ": " + env.error();
}

void program_doorbell_vector(Env& env, int host, bool masked) {
  const uint32_t entry = GDV_VEC_DOORBELL;
  env.reg_write(host, GDV_HREG_MSIX_ADDR_LO(entry), static_cast<uint32_t>(msix_address(host, GDV_VEC_DOORBELL)));
  env.reg_write(host, GDV_HREG_MSIX_ADDR_HI(entry), static_cast<uint32_t>(msix_address(host, GDV_VEC_DOORBELL) >> 32));
  env.reg_write(host, GDV_HREG_MSIX_DATA(entry), msix_data(host, GDV_VEC_DOORBELL));
  env.wait_op(env.reg_write(host, GDV_HREG_MSIX_CTRL(entry), masked ? GDV_MSIX_CTRL_MASKED : 0));
}

std::string test_doorbell_set_clear(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 1);
  program_doorbell_vector(env, kOwner, false);
  if (!env.error().empty()) return env.error();
  Shot shot(env);
  int step = 1;
  Landing landing;
  std::string error = measure_landing(env, shot, step, landing, run);
  if (!error.empty()) return error;

  // held DB_SET of host 2 against a free DB_CLR of the owner, then a held DB_CLR against a free DB_SET
  const int peer = 2;
  const uint32_t bits = 0x05;
  const uint32_t owned = bits << GDV_DB_HOST_SHIFT(peer);
  for (const uint32_t mask : {~owned, 0xFFFFFFFFu}) {
    const std::string masking = mask == 0xFFFFFFFFu ? ", masked" : ", unmasked";
    const int set_land = landing.held[0];
    for (int offset = set_land - landing.free - 4; offset <= set_land - landing.free + 4; ++offset) {
      std::vector<Part> parts = {db_part(peer, false, bits, 0, true, 0), db_part(kOwner, true, 0xFFFFFFFFu, offset)};
      error = db_step(env, shot, parts, landing, mask,
                      "held DB_SET, DB_CLR issued at " + std::to_string(offset) + masking);
      if (!error.empty()) return error;
    }
    const int clear_land = landing.held[1];
    for (int offset = clear_land - landing.free - 4; offset <= clear_land - landing.free + 4; ++offset) {
      std::vector<Part> parts = {db_part(kOwner, true, owned, 0, true, 1), db_part(peer, false, bits, offset)};
      error = db_step(env, shot, parts, landing, mask,
                      "held DB_CLR, DB_SET issued at " + std::to_string(offset) + masking);
      if (!error.empty()) return error;
    }
  }

  // three peers ring while the owner clears everything, all landing in one cycle
  {
    const int meet = landing.held[1];
    std::vector<Part> parts = {
        db_part(kOwner, true, 0xFFFFFFFFu, meet - landing.held[2], true, 2),
        db_part(0, false, 0x81, meet - landing.held[1], true, 1),
        db_part(2, false, 0x18, meet - landing.held[0], true, 0),
        db_part(3, false, 0x42, meet - landing.free),
    };
    error = db_step(env, shot, parts, landing, 0, "three peers against a full DB_CLR in one cycle");
    if (!error.empty()) return error;
  }

  // a masked vector leaves the message pending until it is unmasked
  {
    program_doorbell_vector(env, kOwner, true);
    const uint64_t before = env.scoreboard.messages(kOwner, GDV_VEC_DOORBELL);
    env.reg_write(kOwner, GDV_HREG_DB_CLR, 0xFFFFFFFFu);
    env.wait_op(env.reg_write(kOwner, GDV_HREG_DB_MASK_CLR, 0xFFFFFFFFu));
    std::vector<Part> parts = {db_part(peer, false, bits, 0, true, 0),
                               db_part(kOwner, true, 0xFFFFFFFFu, landing.held[0] - landing.free)};
    error = shot.fire(parts);
    if (!error.empty()) return "masked vector: " + error;
    env.run(200);
    const uint32_t pending = env.reg_read_wait(kOwner, GDV_HREG_MSIX_PBA);
    if (pending != (1u << GDV_VEC_DOORBELL) && env.error().empty())
      return "masked vector: MSIX_PBA reads " + hex(pending) + " after the doorbell rang";
    if (env.scoreboard.messages(kOwner, GDV_VEC_DOORBELL) != before) return "masked vector: a message was sent";
    env.reg_write(kOwner, GDV_HREG_MSIX_CTRL(GDV_VEC_DOORBELL), 0);
    if (!env.run_until([&] { return env.scoreboard.messages(kOwner, GDV_VEC_DOORBELL) == before + 1; }, 2000))
      return env.error().empty() ? "masked vector: no message after the unmask" : env.error();
    if (env.reg_read_wait(kOwner, GDV_HREG_MSIX_PBA) != 0 && env.error().empty())
      return "masked vector: MSIX_PBA still set after the message";
    if (env.reg_read_wait(kOwner, GDV_HREG_DB) != owned && env.error().empty())
      return "masked vector: DB lost the bits of the DB_SET that met the DB_CLR";
  }
  return finish(env);
}

bool all_done(const std::vector<OpPtr>& ops) {
  return std::all_of(ops.begin(), ops.end(), [](const OpPtr& op) { return op->done; });
}

// APB reads of one scratchpad until it holds the last value of `order`, which the values seen must follow.
// changed is set to the cycle of the first read that no longer shows the first value.
std::string watch_spad(Env& env, int spad, const std::vector<uint32_t>& order, uint64_t timeout,
                       uint64_t* changed = nullptr) {
  size_t position = 0;
  std::string seen;
  const uint64_t end = env.cycle() + timeout;
  while (env.cycle() < end) {
    const uint32_t value = env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(spad)));
    if (!env.error().empty()) return env.error();
    const auto found = std::find(order.begin() + position, order.end(), value);
    if (found == order.end()) {
      return "SPAD[" + std::to_string(spad) + "] reads " + hex(value) + " after" + seen +
             ", out of the order its writes were issued in";
    }
    if (seen.empty() || found != order.begin() + position) seen += " " + hex(value);
    if (changed && position == 0 && found != order.begin()) *changed = env.cycle();
    position = found - order.begin();
    if (position + 1 == order.size()) return {};
  }
  return "SPAD[" + std::to_string(spad) + "] never reached " + hex(order.back()) + ", seen" + seen;
}

// polls a host's DB until one of `bits` is set, then returns what a scratchpad read right after shows
std::string ring_then_read(Env& env, int host, uint32_t bits, int spad, uint64_t timeout, uint32_t& value_after,
                           uint64_t& rung_cycle) {
  const uint64_t end = env.cycle() + timeout;
  while (env.cycle() < end) {
    OpPtr read = env.reg_read(host, GDV_HREG_DB);
    if (!env.wait_op(read)) return env.error();
    if (Env::read_word(read) & bits) {
      rung_cycle = read->done_cycle;
      value_after = env.reg_read_wait(host, GDV_HREG_SPAD(spad));
      return env.error();
    }
  }
  return "DB of host " + std::to_string(host) + " never showed " + hex(bits);
}

std::string test_reg_queue_full(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  for (int host = 0; host < kHosts; ++host) map_windows(env, host, 3);
  env.setup_group(0, 2, 0);
  if (!env.error().empty()) return env.error();
  const int host = 0;
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.id == uint32_t(host); };
  uint64_t later_landed = 0;
  env.on_mem_write = [&](const MemWrite& write) {
    if (write.id != uint32_t(host) || (write.addr >> 32) != (window_xlat(host, 1) >> 32)) return;
    ++later_landed;
  };

  // memory writes with their Bs held, and four peer-visible writes behind them
  for (int index = 0; index < 4; ++index)
    env.host_write(host, 1, window_base(host, 0) + 256 * index, random_bytes(env.random, 256));
  const uint32_t first = 0xA1A10001u;
  const uint32_t second = 0xA1A10002u;
  const std::vector<OpPtr> queued = {
      env.reg_write(host, GDV_HREG_SPAD(0), first),
      env.reg_write(host, GDV_HREG_DB_SET(1), 0x01),
      env.reg_write(host, GDV_HREG_SPAD(0), second),
      env.reg_write(host, GDV_HREG_DB_SET(2), 0x02),
  };

  // memory traffic and a flush of an idle group behind them go on
  std::vector<OpPtr> later;
  for (int index = 0; index < 4; ++index)
    later.push_back(
        env.host_write(host, 2, window_base(host, 1) + 0x1000 + 256 * index, random_bytes(env.random, 256)));
  for (int index = 0; index < 2; ++index)
    later.push_back(env.host_read(host, 3 + index, window_base(host, 1) + 0x8000 + 256 * index, 256));
  env.reg_write(host, GDV_HREG_FLUSH_REQ, (2u << GDV_FLUSH_REQ_GROUP_SHIFT) | 0x77);

  // and so do the other hosts, registers included
  std::vector<OpPtr> others;
  for (int other = 1; other < kHosts; ++other) {
    others.push_back(env.host_write(other, 1, window_base(other, 0) + 0x400, random_bytes(env.random, 256)));
    others.push_back(env.reg_write(other, GDV_HREG_SPAD(8 + other), 0xB0B00000u | uint32_t(other)));
    others.push_back(env.host_read(other, 2, window_base(other, 0) + 0x400, 256));
    others.push_back(env.reg_read(other, GDV_HREG_SPAD(8 + other), 0x45));
  }
  if (!env.run_until([&] { return all_done(queued) && all_done(later) && all_done(others); }, 4000))
    return stuck(env, "traffic behind the held register queue did not complete");
  if (!env.run_until([&] { return env.scoreboard.records(host, 2) == 1; }, 2000))
    return env.error().empty() ? "the flush of group 2 waited behind the register queue" : env.error();
  if (!env.run_until([&] { return later_landed == 4; }, 2000))
    return env.error().empty() ? std::to_string(later_landed) + " of the 4 later memory writes reached memory"
                               : env.error();
  for (int other = 1; other < kHosts; ++other) {
    const uint32_t value = env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(8 + other)));
    if (value != (0xB0B00000u | uint32_t(other)) && env.error().empty())
      return "SPAD[" + std::to_string(8 + other) + "] of host " + std::to_string(other) + " reads " + hex(value);
  }
  if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(0))) != 0 && env.error().empty())
    return "SPAD[0] took a write queued behind memory writes whose Bs are held";
  if (env.reg_read_wait(1, GDV_HREG_DB) != 0 && env.error().empty())
    return "DB_SET of host 1 took effect before the held Bs";

  // with the queue full, a fifth register operation waits at the ordering point and the host's later requests
  // wait behind it, while the other hosts go on
  const uint32_t third = 0xA1A10003u;
  OpPtr fifth = env.reg_write(host, GDV_HREG_SPAD(1), third);
  std::vector<OpPtr> last = {
      env.host_write(host, 6, window_base(host, 1) + 0x2000, random_bytes(env.random, 256)),
      env.host_read(host, 7, window_base(host, 1) + 0x9000, 256),
  };
  std::vector<OpPtr> others_full;
  for (int other = 1; other < kHosts; ++other) {
    others_full.push_back(env.host_write(other, 1, window_base(other, 0) + 0x800, random_bytes(env.random, 256)));
    others_full.push_back(env.reg_read(other, GDV_HREG_SPAD(8 + other), 0x47));
  }
  if (!env.run_until([&] { return all_done(others_full); }, 4000))
    return stuck(env, "other hosts waited behind a full register queue");
  OpPtr read_back = env.reg_read(host, GDV_HREG_SPAD(0), 0x46);
  env.run(1000);
  if (!env.error().empty()) return env.error();
  if (later_landed != 4) return "a memory write behind the full register queue reached memory before the held Bs";
  if (last[1]->done) return "a read behind the full register queue returned before the held Bs";
  if (read_back->done) return "a register read behind the held register writes returned before their Bs";
  if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(1))) != 0 && env.error().empty())
    return "a register write behind the full queue took effect before the held Bs";
  if (!env.error().empty()) return env.error();

  // release: every operation lands once and in issue order
  holding = false;
  const uint64_t released = env.cycle();
  std::string error = watch_spad(env, 0, {0, first, second}, 4000);
  if (!error.empty()) return error;
  uint32_t seen = 0;
  uint64_t rung = 0;
  error = ring_then_read(env, 1, 0x01, 0, 4000, seen, rung);
  if (!error.empty()) return error;
  if (seen != first && seen != second) return "host 1 saw its doorbell and then SPAD[0] as " + hex(seen);
  error = ring_then_read(env, 2, 0x02, 0, 4000, seen, rung);
  if (!error.empty()) return error;
  if (seen != second) return "host 2 saw its doorbell and then SPAD[0] as " + hex(seen) + ", expected " + hex(second);
  if (!env.wait_op(read_back)) return env.error();
  if (Env::read_word(read_back) != second) return "host 0 read SPAD[0] as " + hex(Env::read_word(read_back));
  error = watch_spad(env, 1, {0, third}, 2000);
  if (!error.empty()) return error;
  run.figures.push_back("queued register writes landed within " + std::to_string(env.cycle() - released) +
                        " cycles of the release");

  // no operation lands a second time
  env.reg_write(1, GDV_HREG_DB_CLR, 0x01);
  env.reg_write(2, GDV_HREG_DB_CLR, 0x02);
  env.apb_write(static_cast<uint16_t>(GDV_AREG_SPAD(0)), 0x5A5A0000u);
  env.apb_write(static_cast<uint16_t>(GDV_AREG_SPAD(1)), 0x5A5A0001u);
  env.run(1000);
  if (env.reg_read_wait(1, GDV_HREG_DB) != 0 && env.error().empty()) return "host 1 DB set again after DB_CLR";
  if (env.reg_read_wait(2, GDV_HREG_DB) != 0 && env.error().empty()) return "host 2 DB set again after DB_CLR";
  if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(0))) != 0x5A5A0000u && env.error().empty())
    return "SPAD[0] written again after the release";
  if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(1))) != 0x5A5A0001u && env.error().empty())
    return "SPAD[1] written again after the release";
  if (!env.run_until([&] { return all_done(last) && later_landed == 5; }, 2000))
    return stuck(env, "memory traffic behind the fifth register write never completed");
  env.on_mem_write = nullptr;
  env.fabric->hold_b = nullptr;
  if (!fifth->done) return "the fifth register write got no B after the release";
  return finish(env);
}

// 128 writes of one host with their Bs held, the host's cap, then peer-visible register writes behind them
struct CapHold {
  std::vector<OpPtr> writes;
  std::vector<OpPtr> registers;
  uint64_t landed = 0;
};

std::string fill_cap(Env& env, int host, int round, CapHold& hold) {
  const int cap = 128;
  for (int index = 0; index < cap; ++index) {
    hold.writes.push_back(env.host_write(host, index % 4, window_base(host, 0) + 0x10000 * round + 64 * index,
                                         random_bytes(env.random, 64)));
  }
  if (!env.run_until([&] { return hold.landed == uint64_t(cap); }, 5000))
    return stuck(env, std::to_string(hold.landed) + " of " + std::to_string(cap) + " writes reached memory");
  return {};
}

std::string test_barrier_hold(TestRun& run) {
  Env env(run.seed, run.argc, run.argv);
  env.start();
  const int host = 2;
  const int peer = 3;
  map_windows(env, host, 1);
  program_doorbell_vector(env, peer, false);
  env.wait_op(env.reg_write(peer, GDV_HREG_DB_MASK_CLR, GDV_DB_HOST_MASK(host)));
  if (!env.error().empty()) return env.error();
  bool holding = true;
  env.fabric->hold_b = [&](const MemWrite& write) { return holding && write.id == uint32_t(host); };
  CapHold hold;
  env.on_mem_write = [&](const MemWrite& write) {
    if (write.id == uint32_t(host)) ++hold.landed;
  };

  // late release: the operations land once, after every held B
  const uint64_t start = env.cycle();
  std::string error = fill_cap(env, host, 0, hold);
  if (!error.empty()) return "late release: " + error;
  const uint32_t first = 0xC4C40001u;
  const uint32_t second = 0xC4C40002u;
  hold.registers = {env.reg_write(host, GDV_HREG_SPAD(4), first), env.reg_write(host, GDV_HREG_DB_SET(peer), 0x10),
                    env.reg_write(host, GDV_HREG_SPAD(4), second)};
  OpPtr beyond = env.host_write(host, 1, window_base(host, 0) + 0x8000, random_bytes(env.random, 64));
  while (env.cycle() < start + 20000) {
    env.run(1000);
    if (!env.error().empty()) return env.error();
    if (hold.landed != 128) return "host " + std::to_string(host) + " put " + std::to_string(hold.landed) +
                                   " writes on the memory port with 128 Bs held";
    if (env.reg_read_wait(peer, GDV_HREG_DB) != 0 && env.error().empty())
      return "DB_SET took effect at cycle " + std::to_string(env.cycle()) + " with 128 Bs held";
    if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(4))) != 0 && env.error().empty())
      return "SPAD write took effect at cycle " + std::to_string(env.cycle()) + " with 128 Bs held";
  }
  holding = false;
  const uint64_t released = env.cycle();
  uint64_t changed = 0;
  error = watch_spad(env, 4, {0, first, second}, 4000, &changed);
  if (!error.empty()) return "late release: " + error;
  uint64_t last_b = 0;
  for (const OpPtr& write : hold.writes)
    last_b = std::max(last_b, env.scoreboard.host_write_b_cycle(host, write->record));
  if (last_b == 0 || last_b < released) return "late release: a held write has no memory B after the release";
  if (changed < last_b)
    return "late release: APB saw SPAD[4] change at cycle " + std::to_string(changed) + ", before the last held B at " +
           std::to_string(last_b);
  uint32_t seen = 0;
  uint64_t rung = 0;
  error = ring_then_read(env, peer, 0x10u << GDV_DB_HOST_SHIFT(host), 4, 4000, seen, rung);
  if (!error.empty()) return "late release: " + error;
  if (rung < last_b)
    return "late release: DB_SET seen at cycle " + std::to_string(rung) + ", before the last held B at " +
           std::to_string(last_b);
  if (seen != first && seen != second) return "late release: SPAD[4] reads " + hex(seen) + " once the doorbell rang";
  if (!env.wait_op(beyond)) return env.error();
  if (!env.run_until([&] { return env.scoreboard.messages(peer, GDV_VEC_DOORBELL) == 1; }, 2000))
    return env.error().empty() ? "late release: no doorbell message" : env.error();
  env.reg_write(peer, GDV_HREG_DB_CLR, 0xFFFFFFFFu);
  env.run(1000);
  if (env.reg_read_wait(peer, GDV_HREG_DB) != 0 && env.error().empty()) return "late release: DB_SET landed twice";
  if (env.scoreboard.messages(peer, GDV_VEC_DOORBELL) != 1) return "late release: a second doorbell message";
  run.figures.push_back("late release: Bs held " + std::to_string(released - start) + " cycles, last B at cycle " +
                        std::to_string(last_b) + ", SPAD[4] seen changed at " + std::to_string(changed) +
                        ", doorbell seen at " + std::to_string(rung));

  // link-down behind the held operations: they are stale and never land, whether the Bs return during the
  // link-down or after it
  env.scoreboard.persistent_errors_expected = true;
  for (int round = 1; round <= 2; ++round) {
    const std::string label = round == 1 ? "release during the link-down: " : "release after the link-down: ";
    if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, label + "not idle");
    holding = true;
    hold = CapHold();
    error = fill_cap(env, host, round, hold);
    if (!error.empty()) return label + error;
    const uint32_t stale = 0xD5D50000u | uint32_t(round);
    hold.registers = {env.reg_write(host, GDV_HREG_SPAD(5), stale), env.reg_write(host, GDV_HREG_DB_SET(peer), 0x20)};
    if (!env.run_until([&] { return all_done(hold.registers); }, 2000)) return stuck(env, label + "register writes");
    env.run(500);

    env.set_link(host, false);
    env.run(40);
    if (round == 1) {
      holding = false;
      env.run(400);
    }
    env.set_link(host, true);
    env.run(2);
    if (round == 2) {
      env.run(400);
      holding = false;
    }
    if (!env.run_until([&] { return env.idle(); }, 5000)) return stuck(env, label + "not idle after the release");
    env.run(1000);
    if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(5))) != 0 && env.error().empty())
      return label + "a SPAD write from before the link-down took effect";
    if (env.reg_read_wait(peer, GDV_HREG_DB) != 0 && env.error().empty())
      return label + "a DB_SET from before the link-down took effect";
    if (!env.error().empty()) return label + env.error();

    // the new driver's own write lands
    env.reg_write(host, GDV_HREG_SPAD(5), 0xE6E60000u | uint32_t(round));
    env.run(kLandCycles);
    if (env.apb_read(static_cast<uint16_t>(GDV_AREG_SPAD(5))) != (0xE6E60000u | uint32_t(round)) && env.error().empty())
      return label + "the new driver's SPAD write did not land";
    env.apb_write(static_cast<uint16_t>(GDV_AREG_SPAD(5)), 0);
  }
  env.on_mem_write = nullptr;
  env.fabric->hold_b = nullptr;
  return finish(env);
}

}  // namespace

const std::vector<TestEntry>& register_tests() {
  static const std::vector<TestEntry> tests = {
      {"spad_same_cycle", test_spad_same_cycle},
      {"doorbell_set_clear", test_doorbell_set_clear},
      {"reg_queue_full", test_reg_queue_full},
      {"barrier_hold", test_barrier_hold},
  };
  return tests;
}

}  // namespace gdv
