// ============================================================================
// tests.cpp: named top-level tests and the testbench entry point
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <string>
#include <zlib.h>

#include "bench.h"

using namespace bench;

namespace {


// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
void boot(Bench& b) {
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
}

std::vector<Frame> frames_of(std::initializer_list<const char*> sets) {
  std::vector<Frame> all;
  for (const char* set : sets) {
    const auto frames = load_frames(set);
    all.insert(all.end(), frames.begin(), frames.end());
  }
  return all;
}

void queue(Bench& b, bool ingress, int port, const std::vector<Frame>& frames, int repeat,
           bool shuffle = false) {
  std::vector<Frame> order;
  for (int r = 0; r < repeat; ++r) order.insert(order.end(), frames.begin(), frames.end());
  if (shuffle) std::shuffle(order.begin(), order.end(), b.rng);
  for (const Frame& frame : order) {
    Send send;
    send.frame = frame;
    b.send(ingress, port, send);
  }
}

void set_plan(Bench& b, const TrafficPlan& plan) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.path(false, port).plan = plan;
    b.path(true, port).plan = plan;
  }
}

void commit_all(Bench& b, const Settings& tx, const Settings& rx) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    Settings port_tx = tx, port_rx = rx;
    port_tx.latency += 0x100 * port;
    port_rx.latency += 0x300 * port;
    b.commit(port, port_tx, port_rx);
  }
}

void check_irq(Bench& b, uint32_t mask, bool set, const std::string& what) {
  const uint32_t status = b.read(REG_IRQ_STATUS);
  if (((status & mask) != 0) != set) {
    char text[200];
    std::snprintf(text, sizeof(text), "%s: IRQ_STATUS 0x%08x, expected bits 0x%x %s", what.c_str(),
                  status, mask, set ? "set" : "clear");
    b.fail(text);
  }
}

// runs queued traffic to the end and reads the counters
void drain(Bench& b) {
  b.quiesce();
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Register tests
// ----------------------------------------------------------------------------
void test_apb_basic(Bench& b) {
  boot(b);
  b.expect_read(REG_CONFIG, NUM_PORTS | (MAX_VLAN << 4) | (32u << 8), "CONFIG");
  bool err = false;
  b.read(0x0FC, &err);
  if (!err) b.fail("read of unmapped 0x0FC: expected PSLVERR");
  b.expect_write(0x3F0, 1, false, "unmapped write");
  b.expect_read(REG_ID + 2, ID_VALUE, "ID with address bits 1:0 set");

  // shadow registers and their field widths
  b.expect_write(REG_SET_TX_LATENCY, 0xFFFFFFFF, true, "SET_TX_LATENCY");
  b.expect_read(REG_SET_TX_LATENCY, 0x00FFFFFF, "SET_TX_LATENCY width");
  b.expect_write(REG_SET_ASYMMETRY, 0x08000001, true, "SET_ASYMMETRY");
  b.expect_read(REG_SET_ASYMMETRY, 0xF8000001, "SET_ASYMMETRY sign extension");
  b.expect_write(REG_SET_TX_ACTIONS, 0xFFFFFFFF, true, "SET_TX_ACTIONS");
  b.expect_read(REG_SET_TX_ACTIONS, 0x0000FFFF, "SET_TX_ACTIONS width");
  b.expect_write(REG_SET_RX_ACTIONS, 0x12345678, true, "SET_RX_ACTIONS");
  b.expect_read(REG_SET_RX_ACTIONS, 0x00005678, "SET_RX_ACTIONS width");
  b.expect_write(REG_SET_RX_LATENCY, 0x00ABCDEF, true, "SET_RX_LATENCY");
  b.expect_read(REG_SET_RX_LATENCY, 0x00ABCDEF, "SET_RX_LATENCY");

  // strobes other than all four lanes are refused without effect
  b.expect_write(REG_SET_TX_LATENCY, 0x00000123, false, "partial strobe", 0x3);
  b.expect_read(REG_SET_TX_LATENCY, 0x00FFFFFF, "SET_TX_LATENCY after a refused write");

  // commit to a port that does not exist, which a 3-bit PORT field can name below eight ports
  if (NUM_PORTS < 8) {
    b.expect_write(REG_SET_PORT, NUM_PORTS, true, "SET_PORT");
    b.expect_read(REG_SET_PORT, NUM_PORTS, "SET_PORT");
    b.expect_write(REG_SET_COMMIT, 1, false, "GO with SET_PORT >= NUM_PORTS");
  }

  // the shadow is locked while a commit runs
  const Settings tx = make_settings(0x1000, 0, PASS), rx = make_settings(0x2000, 0, PASS);
  b.write_shadow(0, tx, rx);
  b.expect_write(REG_SET_COMMIT, 1, true, "GO");
  b.expect_write(REG_SET_TX_LATENCY, 0x777, false, "shadow write in the cycle after GO");
  b.expect_write(REG_SET_COMMIT, 1, false, "GO while BUSY");
  b.run_until([&] { return (b.read(REG_SET_COMMIT) & 1) == 0; }, 5000);
  b.expect_read(REG_SET_TX_LATENCY, 0x1000, "shadow after the refused write");
  const uint32_t status = b.read(REG_PORT_STATUS);
  if ((status & 0xFF) != (1u << NUM_PORTS) - 1 || !((status >> 16) & 1)) {
    b.fail("PORT_STATUS after a commit to port 0 is " + std::to_string(status) +
           ", expected RX_READY on every port and RX_VALID[0]");
  }

  // interrupts
  b.expect_write(REG_IRQ_ENABLE, 0x1FF, true, "IRQ_ENABLE");
  b.expect_read(REG_IRQ_ENABLE, 0x1FF, "IRQ_ENABLE");

  // time-of-day registers, every value from the model
  for (uint32_t offset = 0x100; offset < 0x130; offset += 4) b.read(offset);
  b.write(REG_PHC_SEC_HI, 0x0000ABCD);
  b.write(REG_PHC_SEC_LO, 0x12345678);
  b.write(REG_PHC_NSEC, 999999999);
  b.read(REG_PHC_SEC_HI);
  b.read(REG_PHC_SEC_LO);
  b.read(REG_PHC_NSEC);
  b.write(REG_PHC_CMD, PHC_CAPTURE | PHC_LOAD);
  b.write(REG_PHC_CMD, PHC_CAPTURE);
  for (uint32_t offset = 0x110; offset < 0x124; offset += 4) b.read(offset);
  b.write(REG_PHC_NSEC, 1000000000);
  b.write(REG_PHC_CMD, PHC_LOAD);
  b.write(REG_PHC_NSEC, 5);
  b.write(REG_PHC_CMD, PHC_LOAD);
  b.write(REG_PHC_SEC_LO, 1);
  b.read(REG_PHC_STATUS);
  b.run_core(80);
  b.read(REG_PHC_STATUS);
  b.write(REG_PHC_INCR_FRAC, 0x12345678);
  b.write(REG_PHC_INCR_NS, 3);
  b.read(REG_PHC_INCR_NS);
  b.run_core(10);
  b.write(REG_PHC_CMD, PHC_CAPTURE);
  for (uint32_t offset = 0x110; offset < 0x124; offset += 4) b.read(offset);
  check_irq(b, IRQ_STEP_DONE, true, "after a load");
  b.expect_write(REG_IRQ_STATUS, IRQ_STEP_DONE, true, "IRQ_STATUS clear");
  check_irq(b, IRQ_STEP_DONE, false, "after clearing STEP_DONE");
}

// ----------------------------------------------------------------------------
// Traffic tests
// ----------------------------------------------------------------------------
// egress edits with one action on every event type, idle-free non-PTP traffic on ingress
void egress_test(Bench& b, std::initializer_list<const char*> sets, const Settings& tx, int repeat = 2) {
  boot(b);
  commit_all(b, tx, make_settings(0x4000, 0, PASS));
  const auto frames = frames_of(sets);
  const auto others = frames_of({"non_ptp"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, repeat, port >= 2);
    queue(b, true, port, others, 1);
  }
  drain(b);
}

void test_egress_l2_add(Bench& b) {
  egress_test(b, {"l2_events"}, per_type(0x12345, -0x5432, {ADD, ADD, ADD, ADD}, 0b1100));
}

void test_egress_l2_insert(Bench& b) {
  egress_test(b, {"l2_events"}, per_type(0xFFFFFF, 0x7FFFFFF, {INSERT, INSERT, INSERT, INSERT}, 0b0101));
}

void test_egress_udp4_add(Bench& b) {
  egress_test(b, {"udp4_events"}, per_type(0x8000, 0x12345, {ADD, ADD, ADD, ADD}, 0b0011));
}

void test_egress_udp4_insert(Bench& b) {
  egress_test(b, {"udp4_events"}, per_type(0x10000, 0, {INSERT, INSERT, INSERT, INSERT}));
}

void test_egress_udp4_origin(Bench& b) {
  egress_test(b, {"udp4_origin", "udp4_events"}, per_type(0x3000, 0, {INSERT, ADD, INSERT, ADD}));
  check_irq(b, IRQ_ORIGIN_NONZERO, true, "after UDP/IPv4 inserts on non-zero originTimestamps");
}

void test_ipv4_options(Bench& b) {
  egress_test(b, {"ipv4_options"}, per_type(0x2222, -1, {ADD, INSERT, PASS, PASS}, 0b0001));
}

void test_bad_fcs(Bench& b) {
  boot(b);
  commit_all(b, per_type(0x1000, 0, {INSERT, ADD, ADD, ADD}), make_settings(0x2000, 0, PASS));
  const auto frames = frames_of({"bad_fcs"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, 2);
    queue(b, true, port, frames, 2);
  }
  drain(b);
}

void test_non_ptp(Bench& b) {
  boot(b);
  const Settings all = make_settings(0x5555, 0x1111, ADD, true, true);
  commit_all(b, all, all);
  const auto frames = frames_of({"non_ptp"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, 3, true);
    queue(b, true, port, frames, 3, true);
  }
  drain(b);
}

void test_general_messages(Bench& b) {
  boot(b);
  commit_all(b, make_settings(0x5555, 0x1111, INSERT, true, true),
             make_settings(0x5555, 0x1111, SUB, true, true));
  const auto frames = frames_of({"general"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, 2, true);
    queue(b, true, port, frames, 2, true);
  }
  drain(b);
}

void test_runts(Bench& b) {
  boot(b);
  commit_all(b, make_settings(0x100, 0, ADD), make_settings(0x100, 0, SUB));
  const auto frames = frames_of({"runts"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, 2);
    queue(b, true, port, frames, 2);
  }
  b.quiesce();

  // runts closer than ten words
  const auto events = frames_of({"l2_events"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int ingress = 0; ingress < 2; ++ingress) {
      for (int k = 0; k < 12; ++k) {
        Send send;
        send.frame = k % 3 == 2 ? events[k % events.size()] : frames[k % 2 == 0 ? 0 : 2];
        send.close = true;
        b.send(ingress != 0, port, send);
      }
    }
  }
  drain(b);
}

// runts of 17 to 20 bytes followed by a start four words after theirs (displaced) or five
void test_displaced(Bench& b) {
  boot(b);
  const auto runts = frames_of({"short_runts"});
  const auto events = frames_of({"l2_events"});
  const Settings phases[2][2] = {
      {per_type(0x100, 0, {ADD, ADD, INSERT, ADD}), per_type(0x100, 0, {SUB, SUB, ADD, SUB})},
      {make_settings(0x100, 0, PASS), make_settings(0x100, 0, PASS)},
  };
  for (const auto& phase : phases) {
    commit_all(b, phase[0], phase[1]);
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (int ingress = 0; ingress < 2; ++ingress) {
        for (int k = 0; k < 20; ++k) {
          Send runt;
          runt.frame = runts[k % runts.size()];
          runt.lane4 = 0;
          b.send(ingress != 0, port, runt);
          Send next;
          next.frame = events[(k + port) % events.size()];
          next.lane4 = (k / static_cast<int>(runts.size())) % 2 == 0 ? 1 : 0;
          next.close = true;
          b.send(ingress != 0, port, next);
        }
      }
    }
    drain(b);
  }

  // every runt of 18 to 20 bytes met a start four words after its own at least once
  for (int index = 0; index < NUM_PATHS; ++index) {
    const PathState& state = b.path(index >= NUM_PORTS, index % NUM_PORTS);
    size_t close = 0;
    for (const Segment& segment : state.segments) {
      for (size_t k = 1; k < segment.starts.size(); ++k) {
        const bool candidate = segment.starts[k - 1].name.rfind("runt", 0) == 0 &&
                               segment.starts[k - 1].name.find("event") != std::string::npos &&
                               segment.starts[k - 1].name != "runt17_l2_event";
        if (candidate && segment.starts[k].index - segment.starts[k - 1].index == 4) close++;
      }
    }
    if (close < 12) b.fail(state.name + ": only " + std::to_string(close) + " displaced candidate runts");
  }
}

// ----------------------------------------------------------------------------
// VLAN tags and UDP/IPv6
// ----------------------------------------------------------------------------
void test_egress_vlan_add(Bench& b) {
  egress_test(b, {"vlan_events"}, per_type(0x23456, 0x4321, {ADD, ADD, ADD, ADD}, 0b1010));
}

void test_egress_vlan_insert(Bench& b) {
  egress_test(b, {"vlan_events"}, per_type(0x10203, -0x77, {INSERT, INSERT, INSERT, INSERT}, 0b0110));
}

void test_egress_udp6_add(Bench& b) {
  egress_test(b, {"udp6_events"}, per_type(0x5678, 0x1F00, {ADD, ADD, ADD, ADD}, 0b1001));
}

void test_egress_udp6_insert(Bench& b) {
  egress_test(b, {"udp6_events"}, per_type(0xABCDE, 0x3C, {INSERT, INSERT, INSERT, INSERT}, 0b0010));
}

// ingress asymmetry needs no time, subtract on Delay_Req gets the error character
void test_ingress_tagged(Bench& b) {
  boot(b);
  // the asymmetry register is shared by both directions of a port
  commit_all(b, make_settings(0, 0x3456, PASS), per_type(0x800, 0x3456, {PASS, SUB, PASS, INSERT}, 0b1101));
  const auto frames = frames_of({"vlan_events", "udp6_events"});
  for (int port = 0; port < NUM_PORTS; ++port) queue(b, true, port, frames, 1, port % 2 == 1);
  drain(b);
}

// a build without VLAN support passes every tagged frame unchanged and uncounted
void test_vlan0_tags(Bench& b) {
  boot(b);
  if (MAX_VLAN != 0) {
    b.fail("vlan0_tags runs only on the MAX_VLAN = 0 build (make top-test-vlan0_tags)");
    return;
  }
  b.expect_read(REG_CONFIG, NUM_PORTS | (32u << 8), "CONFIG of the MAX_VLAN = 0 build");
  commit_all(b, per_type(0x1000, 0x10, {ADD, INSERT, ADD, INSERT}, 0b0001),
             per_type(0x1000, 0x10, {SUB, PASS, PASS, PASS}, 0b0110));
  const auto frames = frames_of({"vlan_events", "udp6_events", "l2_events", "udp4_events"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, 1, true);
    queue(b, true, port, frames, 1, true);
  }
  drain(b);
}

void test_udp_checksums(Bench& b) {
  boot(b);
  const Settings tx = per_type(0x4321, 0, {ADD, ADD, ADD, ADD});
  commit_all(b, tx, make_settings(0, 0, PASS));
  const auto frames = frames_of({"udp_checksums"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    const uint32_t latency = tx.latency + 0x100 * port;
    for (int r = 0; r < 3; ++r) {
      for (const Frame& frame : frames) {
        Send send;
        send.frame = frame;
        if (frame.name == "udp4_csum_pad_sync") {
          // Pick the pad word so that the checksum after the update computes to zero. The
          // correction operand is R + L + H at the sample point, with R from the nominal increment.
          send.patch = [&b, port, latency](Send& self, uint64_t ahead) {
            self.frame.name = "udp4_csum_target_sync";
            std::vector<uint8_t>& bytes = self.frame.bytes;
            const Parsed parsed = parse_frame(bytes);
            const uint64_t point = b.phc_cycle() + ahead + LATENCY;
            const unsigned __int128 residence80 =
                static_cast<unsigned __int128>(point) * 0x28F5C28F6ull;
            const uint64_t residence = static_cast<uint64_t>(residence80 >> 16);
            const PathState& state = b.path(false, port);
            const uint64_t hint = b.hint_of(state, state.cycle + ahead + LATENCY + 1, self.lane4 == 1);
            uint64_t old_corr = 0;
            for (int k = 0; k < 8; ++k) old_corr = (old_corr << 8) | bytes[parsed.ptp_off + 8 + k];
            tune_checksum_pad(bytes, old_corr + residence + latency + hint);
          };
        }
        b.send(false, port, send);
      }
    }
  }
  drain(b);
}

// error and terminate characters inside the fields that are rewritten
void test_control_chars(Bench& b) {
  boot(b);
  commit_all(b, per_type(0x700, 0, {ADD, INSERT, PASS, PASS}), per_type(0x700, 0, {SUB, ADD, PASS, PASS}));
  std::vector<Frame> frames;
  for (const Frame& frame : frames_of({"l2_events", "udp4_events"})) {
    const Parsed parsed = parse_frame(frame.bytes);
    if (parsed.msg_type == 0 || parsed.msg_type == 1) frames.push_back(frame);
  }
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int ingress = 0; ingress < 2; ++ingress) {
      int count = 0;
      for (const Frame& frame : frames) {
        const Parsed parsed = parse_frame(frame.bytes);
        std::vector<size_t> offsets = {parsed.ptp_off + 8, parsed.ptp_off + 11, parsed.ptp_off + 15,
                                       parsed.ptp_off + 34, parsed.ptp_off + 40, parsed.ptp_off + 43,
                                       parsed.ptp_off + 6, frame.bytes.size() - 2};
        if (parsed.cls == 2) offsets.push_back(parsed.csum_off + 1);
        const size_t pick = static_cast<size_t>(count + port) % offsets.size();
        for (uint8_t character : {uint8_t{0xFE}, uint8_t{0xFD}}) {
          Send send;
          send.frame = frame;
          send.inject_offset = static_cast<int>(offsets[pick]);
          send.inject_char = character;
          send.lane4 = (count >> 1) & 1;
          b.send(ingress != 0, port, send);
          count++;
        }
      }
    }
  }
  drain(b);
}

// correctionField split across words by a lane-4 start, and every lane-0 layout
void test_start_lanes(Bench& b) {
  boot(b);
  commit_all(b, per_type(0x1357, 0x2468, {ADD, INSERT, ADD, INSERT}, 0b0100),
             make_settings(0, 0, PASS));
  const auto frames = frames_of({"l2_events", "udp4_events"});
  TrafficPlan plan;
  plan.lane = Lane::FOUR;
  set_plan(b, plan);
  for (int port = 0; port < NUM_PORTS; ++port) queue(b, false, port, frames, 1);
  b.quiesce();
  plan.lane = Lane::ZERO;
  set_plan(b, plan);
  for (int port = 0; port < NUM_PORTS; ++port) queue(b, false, port, frames, 1);
  drain(b);
}

void test_line_rate(Bench& b) {
  boot(b);
  commit_all(b, per_type(0x2000, 0x100, {ADD, INSERT, ADD, ADD}, 0b0001),
             per_type(0x3000, 0x100, {SUB, ADD, SUB, SUB}));
  const auto frames = frames_of({"line_rate"});
  for (Lane lane : {Lane::ZERO, Lane::FOUR}) {
    TrafficPlan plan;
    plan.lane = lane;
    set_plan(b, plan);
    for (int port = 0; port < NUM_PORTS; ++port) {
      queue(b, false, port, frames, 100);
      queue(b, true, port, frames, 100);
    }
    drain(b);
  }
  // every frame started ten words after the one before it
  for (int index = 0; index < NUM_PATHS; ++index) {
    const PathState& state = b.path(index >= NUM_PORTS, index % NUM_PORTS);
    for (const Segment& segment : state.segments) {
      size_t close = 0;
      for (size_t k = 1; k < segment.starts.size(); ++k) {
        if (segment.starts[k].index - segment.starts[k - 1].index == 10) close++;
      }
      if (close < 700) b.fail(state.name + ": only " + std::to_string(close) + " frames at the minimum gap");
    }
  }
}

// ingress actions, mostly before the followers lock: subtract and add then leave with the error character
void test_ingress_actions(Bench& b) {
  boot(b);
  const auto frames = frames_of({"l2_events", "udp4_events"});
  // settings not yet valid: every candidate gets the error character
  for (int port = 0; port < NUM_PORTS; ++port) queue(b, true, port, frames, 1);
  drain(b);
  commit_all(b, make_settings(0, 0, PASS), per_type(0x800, -0x800, {SUB, ADD, INSERT, PASS}, 0b0010, 0b1000));
  for (int port = 0; port < NUM_PORTS; ++port) queue(b, true, port, frames, 2, true);
  drain(b);

  // one kind of action at a time, so that a counter finding names its action
  const Settings phases[] = {make_settings(0x800, 0, INSERT), make_settings(0x800, 0, PASS, false, true),
                             make_settings(0x800, 0x1234, PASS, true), make_settings(0x800, 0, PASS)};
  for (const Settings& rx : phases) {
    commit_all(b, make_settings(0, 0, PASS), rx);
    for (int port = 0; port < NUM_PORTS; ++port) queue(b, true, port, frames, 1);
    drain(b);
  }
}

// ----------------------------------------------------------------------------
// Time of day
// ----------------------------------------------------------------------------
void load_time(Bench& b, uint64_t seconds, uint32_t nanoseconds) {
  b.write(REG_PHC_SEC_HI, static_cast<uint32_t>(seconds >> 32));
  b.write(REG_PHC_SEC_LO, static_cast<uint32_t>(seconds));
  b.write(REG_PHC_NSEC, nanoseconds);
  b.write(REG_PHC_CMD, PHC_LOAD);
  b.run_until([&] { return (b.read(REG_PHC_STATUS) & 1) == 0; }, 2000);
}

void test_second_rollover(Bench& b) {
  boot(b);
  commit_all(b, per_type(0x40000, 0, {INSERT, INSERT, ADD, INSERT}), make_settings(0, 0, PASS));
  const auto frames = frames_of({"line_rate", "udp4_events"});
  for (int pass = 0; pass < 3; ++pass) {
    // the second ends about 1.2 us after the load, inside a run of back-to-back frames
    load_time(b, 0xFFFFFFFFFFFFull - 1 + pass * 0x100000000ull, 999998800 + pass * 7);
    for (int port = 0; port < NUM_PORTS; ++port) queue(b, false, port, frames, 4, true);
    b.quiesce();
    b.write(REG_PHC_CMD, PHC_CAPTURE);
    b.read(REG_PHC_SEC_HI);
    b.read(REG_PHC_SEC_LO);
    b.read(REG_PHC_NSEC);
  }
  b.read_counters();
}

void test_phc_step(Bench& b) {
  boot(b);
  commit_all(b, per_type(0x1000, 0, {INSERT, ADD, INSERT, ADD}), make_settings(0, 0, PASS));
  const auto frames = frames_of({"line_rate", "udp4_events"});
  for (int port = 0; port < NUM_PORTS; ++port) queue(b, false, port, frames, 12, true);
  struct Step {
    uint32_t sec_hi, sec_lo, nsec;
  };
  const Step steps[] = {{0, 0, 500000000},       {0xFFFF, 0xFFFFFFFF, 700000000}, {0, 1, 1},
                        {0, 0, 999999999},       {0xFFFF, 0xFFFFFFFE, 0},         {0, 0, 3}};
  int delay = 1;
  for (const Step& step : steps) {
    b.run_core(static_cast<uint64_t>(delay));
    delay = delay * 7 % 23 + 1;
    b.write(REG_PHC_SEC_HI, step.sec_hi);
    b.write(REG_PHC_SEC_LO, step.sec_lo);
    b.write(REG_PHC_NSEC, step.nsec);
    b.write(REG_PHC_CMD, PHC_STEP);
    // a shadow write and a second command while the step is pending are refused
    b.write(REG_PHC_NSEC, 1);
    b.write(REG_PHC_CMD, PHC_LOAD);
    b.read(REG_PHC_STATUS);
  }
  b.write(REG_PHC_CMD, PHC_CAPTURE);
  b.read(REG_PHC_SEC_LO);
  b.read(REG_PHC_NSEC);
  drain(b);
  check_irq(b, IRQ_STEP_DONE, true, "after steps");
}

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
const Settings RESET_TX = per_type(0x1111, 0x22, {ADD, INSERT, ADD, ADD}, 0b1000);
const Settings RESET_RX = per_type(0x3333, 0x22, {SUB, SUB, ADD, ADD});

void reset_traffic(Bench& b) {
  const auto frames = frames_of({"l2_events", "udp4_events", "line_rate"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    queue(b, false, port, frames, 3, true);
    queue(b, true, port, frames, 3, true);
  }
}

void test_reset_core(Bench& b) {
  boot(b);
  commit_all(b, RESET_TX, RESET_RX);
  reset_traffic(b);
  b.run_core(700);
  const uint64_t begin = b.now();
  b.core_reset(6);
  b.run_until([&] { return b.core_reset_left() == 0; }, 100);
  // the setup phase is in the first cycle after the reset
  b.expect_read(REG_ID, ID_VALUE, "ID read in the first cycle after the core reset");
  b.expect_write(REG_IRQ_ENABLE, 0x5, true, "write right after the core reset");
  b.expect_read(REG_IRQ_ENABLE, 0x5, "IRQ_ENABLE after the core reset");
  b.expect_read(REG_SET_TX_LATENCY, 0, "shadow after the core reset");
  b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  b.run_core(400);
  b.quiesce();
  b.read_counters();
  const uint32_t status = b.read(REG_PORT_STATUS);
  if ((status >> 16) & 0xFF) b.fail("RX_VALID set after a core reset without a commit");
  commit_all(b, RESET_TX, RESET_RX);
  reset_traffic(b);
  drain(b);
}

void test_reset_rx(Bench& b, int port) {
  boot(b);
  commit_all(b, RESET_TX, RESET_RX);
  b.expect_write(REG_RX_DROPPED, 0xFF, true, "RX_DROPPED clear");
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
  reset_traffic(b);
  b.run_core(600 + 37 * port);
  b.write_shadow(port, RESET_TX, RESET_RX);
  const uint64_t begin = b.now();
  b.rx_reset(port, 5);
  b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);
  // GO in the first core cycle after the receive reset: dropped or completed, both are legal
  b.commit_go(port, RESET_TX, RESET_RX, false);
  b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  const uint32_t dropped = b.read(REG_RX_DROPPED);
  if (!((dropped >> port) & 1)) b.fail("RX_DROPPED bit of the reset port not set after its receive reset");
  check_irq(b, IRQ_COMMIT_DROP, true, "after a receive reset");
  b.quiesce();
  b.read_counters();
  b.commit(port, RESET_TX, RESET_RX);
  reset_traffic(b);
  drain(b);
}

// ----------------------------------------------------------------------------
// Random
// ----------------------------------------------------------------------------
Settings random_settings(Bench& b, bool ingress) {
  Settings settings;
  settings.latency = b.rng() & 0xFFFFFF;
  settings.asym = static_cast<int32_t>(b.rng() << 4) >> 4;
  for (auto& action : settings.actions) {
    action.op = static_cast<int>(b.rng() % 4);
    if (ingress && action.op == INSERT && (b.rng() & 1)) action.op = PASS;
    action.asym = b.rng() & 1;
    action.enqueue = (b.rng() % 4) == 0;
  }
  return settings;
}

void test_random(Bench& b) {
  boot(b);
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.set_rx_ppm(port, std::uniform_real_distribution<double>(-100.0, 100.0)(b.rng));
  }
  b.random_hints = true;
  const auto frames = frames_of({"l2_events", "udp4_events", "udp4_origin", "ipv4_options",
                                 "udp_checksums", "non_ptp", "general", "runts", "line_rate",
                                 "bad_fcs"});
  for (int phase = 0; phase < 3; ++phase) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      b.commit(port, random_settings(b, false), random_settings(b, true));
    }
    TrafficPlan plan;
    plan.lane = Lane::RANDOM;
    plan.random_gap = 40;
    plan.ordered_set_rate = 0.2;
    set_plan(b, plan);
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (int ingress = 0; ingress < 2; ++ingress) {
        for (int k = 0; k < 150; ++k) {
          Send send;
          send.frame = frames[b.rng() % frames.size()];
          if (b.rng() % 16 == 0) {
            send.inject_offset = static_cast<int>(b.rng() % send.frame.bytes.size());
            send.inject_char = (b.rng() & 1) ? 0xFE : 0xFD;
          }
          b.send(ingress != 0, port, send);
        }
      }
    }
    // time-of-day changes while frames stream
    b.run_core(300);
    b.write(REG_PHC_INCR_FRAC, b.rng());
    b.write(REG_PHC_INCR_NS, 1 + b.rng() % 3);
    b.run_core(200);
    b.write(REG_PHC_SLEW_RATE, b.rng() & 0x7FFFFFFF);
    b.write(REG_PHC_SLEW_TOTAL, static_cast<uint32_t>(static_cast<int32_t>(b.rng() % 2001) - 1000));
    b.write(REG_PHC_CMD, PHC_SLEW);
    b.run_core(200);
    b.write(REG_PHC_SEC_LO, b.rng());
    b.write(REG_PHC_NSEC, b.rng() % 1000000000);
    b.write(REG_PHC_CMD, (b.rng() & 1) ? PHC_STEP : PHC_LOAD);
    drain(b);
  }
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
struct Test {
  std::function<void(Bench&)> body;
  uint32_t seed;
};

const std::map<std::string, Test>& registry() {
  static const std::map<std::string, Test> tests = {
      {"apb_basic", {test_apb_basic, 1}},
      {"egress_l2_add", {test_egress_l2_add, 1}},
      {"egress_l2_insert", {test_egress_l2_insert, 1}},
      {"egress_udp4_add", {test_egress_udp4_add, 1}},
      {"egress_udp4_insert", {test_egress_udp4_insert, 1}},
      {"egress_udp4_origin", {test_egress_udp4_origin, 1}},
      {"ipv4_options", {test_ipv4_options, 1}},
      {"udp_checksums", {test_udp_checksums, 1}},
      {"bad_fcs", {test_bad_fcs, 1}},
      {"non_ptp", {test_non_ptp, 1}},
      {"general_messages", {test_general_messages, 1}},
      {"runts", {test_runts, 1}},
      {"displaced", {test_displaced, 1}},
      {"egress_vlan_add", {test_egress_vlan_add, 1}},
      {"egress_vlan_insert", {test_egress_vlan_insert, 1}},
      {"egress_udp6_add", {test_egress_udp6_add, 1}},
      {"egress_udp6_insert", {test_egress_udp6_insert, 1}},
      {"ingress_tagged", {test_ingress_tagged, 1}},
      {"vlan0_tags", {test_vlan0_tags, 1}},
      {"control_chars", {test_control_chars, 1}},
      {"start_lanes", {test_start_lanes, 1}},
      {"line_rate", {test_line_rate, 1}},
      {"ingress_actions", {test_ingress_actions, 1}},
      {"second_rollover", {test_second_rollover, 1}},
      {"phc_step", {test_phc_step, 1}},
      {"reset_core", {test_reset_core, 1}},
      {"reset_rx0", {[](Bench& b) { test_reset_rx(b, 0); }, 1}},
      {"reset_rx1", {[](Bench& b) { test_reset_rx(b, 1 % NUM_PORTS); }, 1}},
      {"reset_rx2", {[](Bench& b) { test_reset_rx(b, 2 % NUM_PORTS); }, 1}},
      {"reset_rx3", {[](Bench& b) { test_reset_rx(b, 3 % NUM_PORTS); }, 1}},
      {"random_1", {test_random, 1}},
      {"random_2", {test_random, 2}},
      {"random_3", {test_random, 3}},
  };
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  long seed = -1;
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], "+test=", 6) == 0) name = argv[k] + 6;
    if (std::strncmp(argv[k], "+seed=", 6) == 0) seed = std::strtol(argv[k] + 6, nullptr, 10);
    if (std::strcmp(argv[k], "+list") == 0) {
      for (const auto& entry : registry()) std::printf("%s\n", entry.first.c_str());
      for (const auto& entry : extra_tests()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
  }
  std::function<void(Bench&)> body;
  uint32_t default_seed = 1;
  const auto found = registry().find(name);
  const auto extra = extra_tests().find(name);
  if (found != registry().end()) {
    body = found->second.body;
    default_seed = found->second.seed;
  } else if (extra != extra_tests().end()) {
    body = extra->second.body;
    default_seed = extra->second.seed;
  } else {
    std::fprintf(stderr, "FAIL: unknown test '%s' (+list shows the names)\n", name.c_str());
    return 1;
  }
  Bench bench(name, seed >= 0 ? static_cast<uint32_t>(seed) : default_seed, argc, argv);
  body(bench);
  return bench.finish();
}
