// ============================================================================
// tests_cover.cpp: tests for cover points the other tests leave open
// ============================================================================
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"

using namespace bench;

namespace {


// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
std::vector<Frame> frames_of(const char* set) { return load_frames(set); }

Settings uniform(uint32_t latency, int32_t asym, int op, bool with_asym) {
  Settings settings;
  settings.latency = latency;
  settings.asym = asym;
  for (auto& action : settings.actions) {
    action.op = op;
    action.asym = with_asym;
  }
  return settings;
}

void commit_every_port(Bench& b, const Settings& tx, const Settings& rx) {
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, rx);
}

uint16_t get16(const std::vector<uint8_t>& bytes, size_t offset) {
  return static_cast<uint16_t>((bytes[offset] << 8) | bytes[offset + 1]);
}

// ----------------------------------------------------------------------------
// Ingress UDP/IPv4 checksums
// ----------------------------------------------------------------------------
// Ingress pass with ASYM writes correctionField + A, which needs no time, so the
// padding word can be chosen for an updated checksum that computes to zero.
void test_ingress_udp_checksums(Bench& b) {
  constexpr int32_t ASYM = 0x12345;
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
  commit_every_port(b, uniform(0x100, ASYM, PASS, false), uniform(0x200, ASYM, PASS, true));
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int round = 0; round < 3; ++round) {
      for (const Frame& frame : frames_of("udp_checksums")) {
        Send send;
        send.frame = frame;
        if (frame.name == "udp4_csum_pad_sync") {
          std::vector<uint8_t>& bytes = send.frame.bytes;
          const Parsed parsed = parse_frame(bytes);
          uint64_t old_corr = 0;
          for (int k = 0; k < 8; ++k) old_corr = (old_corr << 8) | bytes[parsed.ptp_off + 8 + k];
          tune_checksum_pad(bytes, old_corr + static_cast<uint64_t>(static_cast<int64_t>(ASYM)));
          send.frame.name = "udp4_csum_target_sync";
        }
        b.send(true, port, send);
      }
    }
  }
  b.quiesce();
  b.read_counters();
  // frame cover points are counted by the path checks
  b.final_checks.push_back([&b] {
    if (cover::count("checksum.ingress.sent_ffff") == 0) {
      b.fail("no ingress UDP/IPv4 candidate left with a checksum of 0xFFFF");
    }
  });
}

// ----------------------------------------------------------------------------
// Control characters in the UDP/IPv6 trailer
// ----------------------------------------------------------------------------
void test_udp6_trailer_chars(Bench& b) {
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
  commit_every_port(b, uniform(0x300, -0x77, ADD, false), uniform(0x200, -0x77, PASS, true));
  int placed = 0;
  for (const Frame& frame : frames_of("udp6_events")) {
    const long trailer = frame_layout(frame.bytes).trailer;
    if (trailer < 0) continue;
    const long end = static_cast<long>(frame.bytes.size());
    const struct {
      long offset;
      uint8_t character;
    } cases[] = {{trailer, 0xFE}, {trailer + 1, 0xFE}, {trailer, 0xFD}, {trailer + 2, 0xFE}, {end - 1, 0xFE}};
    for (const auto& place : cases) {
      if (place.offset >= end) continue;
      for (int ingress = 0; ingress < 2; ++ingress) {
        Send send;
        send.frame = frame;
        send.inject_offset = static_cast<int>(place.offset);
        send.inject_char = place.character;
        b.send(ingress != 0, placed % NUM_PORTS, send);
      }
      placed++;
    }
  }
  if (placed == 0) b.fail("no UDP/IPv6 frame with a trailer in the frame set");
  b.quiesce();
  b.read_counters();
  b.final_checks.push_back([&b] {
    if (cover::count("control.egress.trailer") == 0 || cover::count("control.ingress.trailer") == 0) {
      b.fail("no control character inside a UDP/IPv6 trailer in both directions");
    }
  });
}

// ----------------------------------------------------------------------------
// Receive resets at random points of line-rate traffic
// ----------------------------------------------------------------------------
void test_reset_rx_starts(Bench& b) {
  constexpr int RESETS = 48;
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
  commit_every_port(b, uniform(0x100, 0x10, PASS, false), uniform(0x200, 0x10, PASS, true));
  const auto frames = frames_of("line_rate");
  const int port = NUM_PORTS - 1;
  for (int round = 0; round < 40 * RESETS; ++round) {
    Send send;
    send.frame = frames[round % frames.size()];
    b.send(true, port, send);
  }
  for (int reset = 0; reset < RESETS; ++reset) {
    b.run_core(20 + b.rng() % 23);
    // frames near a reset may count or not, as the counter rules allow
    const uint64_t begin = b.now();
    b.rx_reset(port, 5 + static_cast<int>(b.rng() % 3));
    b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);
    b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  }
  b.quiesce();
  b.read_counters();
  b.final_checks.push_back([&b] {
    if (cover::count("reset.rx.start_first_cycle") == 0) {
      b.fail("no start word in the first receive cycle after any of the receive resets");
    }
  });
}

const RegisterTest tests[] = {
    {"ingress_udp_checksums", test_ingress_udp_checksums},
    {"udp6_trailer_chars", test_udp6_trailer_chars},
    {"reset_rx_starts", test_reset_rx_starts},
};

}  // namespace
