// ============================================================================
// steps.h: common steps of the storage and meet tests
// ============================================================================
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "tsq_model.h"

namespace steps {

using namespace bench;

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

}  // namespace steps
