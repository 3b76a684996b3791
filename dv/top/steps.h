// ============================================================================
// steps.h: common steps of the storage and meet tests
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "tsq_model.h"

namespace steps {

using namespace bench;

constexpr uint32_t NSEC_PER_SEC = 1000000000;
constexpr uint32_t LATENCY_MASK = 0xFFFFFF;
constexpr uint32_t ASYMMETRY_MASK = 0x0FFFFFFF;
constexpr int RESET_CYCLES = 5;

// ----------------------------------------------------------------------------
// Core-cycle record
// ----------------------------------------------------------------------------
// Outputs and the step epoch of every core cycle by core epoch, and actions that run in the pre-edge
// step of a given core edge (numbered as Bench::core_cycle() counts them).
struct CoreWatch {
  explicit CoreWatch(Bench& bench) : b(bench) {}
  Bench& b;
  std::vector<std::vector<uint8_t>> epoch, slew, pps, strobe, irq;
  std::multimap<uint64_t, std::function<void()>> at_edge;

  void sample() {
    const uint64_t edge = b.core_cycle() + 1;
    for (auto it = at_edge.begin(); it != at_edge.end() && it->first <= edge;) {
      if (it->first == edge) it->second();
      it = at_edge.erase(it);
    }
    if (b.core_in_reset()) return;
    const size_t index = b.epochs().size() - 1;
    const size_t cycle = b.phc_cycle() - 1;
    for (auto* list : {&epoch, &slew, &pps, &strobe, &irq}) {
      if (list->size() <= index) list->resize(index + 1);
      (*list)[index].resize(cycle + 1);
    }
    const uint32_t status = b.phc().read(cycle, REG_PHC_STATUS, nullptr);
    epoch[index][cycle] = static_cast<uint8_t>((status >> 4) & 3);
    slew[index][cycle] = static_cast<uint8_t>((status >> 1) & 1);
    pps[index][cycle] = b.pps_out() ? 1 : 0;
    strobe[index][cycle] = b.strobe_out() ? 1 : 0;
    irq[index][cycle] = b.irq_out() ? 1 : 0;
  }
};

inline std::shared_ptr<CoreWatch> attach(Bench& b) {
  auto watch = std::make_shared<CoreWatch>(b);
  b.core_monitors.push_back([watch] { watch->sample(); });
  return watch;
}

// ingress time against its rule: follower bound, rounding to the nanosecond and the 2^-8 ns fold
constexpr double INGRESS_TOLERANCE_NS = 2.56 + 0.5 + 0.01;

inline std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

inline agr_model::Timeline timeline(Bench& b, size_t epoch) {
  const CoreEpoch& core = b.epochs()[epoch];
  return agr_model::Timeline(core.res, core.tod, core.time);
}

inline void boot(Bench& b) {
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
}

inline bool wait_locked(Bench& b) {
  const uint32_t all = ((1u << NUM_PORTS) - 1) << 8;
  uint32_t status = 0;
  for (int poll = 0; poll < 250; ++poll) {
    status = b.read(REG_PORT_STATUS);
    if ((status & all) == all) return true;
    b.run_core(100);
  }
  b.fail("PORT_STATUS " + hex(status) + ": not every follower locked 25000 core cycles after a reset");
  return false;
}

inline void wait_idle_phc(Bench& b) {
  b.run_until([&] { return (b.read(REG_PHC_STATUS) & 1) == 0; }, 2000);
}

inline void load_time(Bench& b, uint64_t seconds, uint32_t nanoseconds, uint32_t command = PHC_LOAD) {
  b.expect_write(REG_PHC_SEC_HI, static_cast<uint32_t>(seconds >> 32) & 0xFFFF, true, "PHC_SEC_HI");
  b.expect_write(REG_PHC_SEC_LO, static_cast<uint32_t>(seconds), true, "PHC_SEC_LO");
  b.expect_write(REG_PHC_NSEC, nanoseconds, true, "PHC_NSEC");
  b.expect_write(REG_PHC_CMD, command, true, "PHC_CMD");
  wait_idle_phc(b);
}

// the frame with another sequenceId and its FCS made good again
inline Frame renumber(const Frame& frame, uint16_t sequence) {
  Frame copy = frame;
  const Parsed parsed = parse_frame(copy.bytes);
  std::vector<uint8_t>& bytes = copy.bytes;
  bytes[parsed.ptp_off + 30] = static_cast<uint8_t>(sequence >> 8);
  bytes[parsed.ptp_off + 31] = static_cast<uint8_t>(sequence);
  const size_t body = bytes.size() - 4;
  const uint32_t fcs = agr_model::crc32_fcs(bytes.data(), body);
  for (int k = 0; k < 4; ++k) bytes[body + k] = static_cast<uint8_t>(fcs >> (8 * k));
  return copy;
}

// failures past the first few are only counted
class Findings {
 public:
  Findings(Bench& b, int reported) : b_(b), reported_(reported) {}
  void add(const std::string& text) {
    if (++count_ <= reported_) b_.fail(text);
  }
  ~Findings() {
    if (count_ > reported_) b_.fail(std::to_string(count_) + " findings in all");
  }

 private:
  Bench& b_;
  int reported_;
  int count_ = 0;
};

}  // namespace steps
