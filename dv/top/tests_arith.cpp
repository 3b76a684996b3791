// ============================================================================
// tests_arith.cpp: correctionField, checksum and trailer arithmetic tests
// ============================================================================
#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <vector>

#include "bench.h"
#include "frame_bytes.h"

using namespace bench;
using namespace frame_bytes;

namespace {

constexpr uint64_t LOCK_LIMIT = 16000;  // core cycles, about 41 us
constexpr int REPORTED = 8;

// correctionField results aimed at by the directed tests, around both ends of the range
const uint64_t TARGETS[] = {0,    1,    2,          ONES,          ONES - 1,  0xFFFF,
                            0x10000, ONES - 0xFFFF, ONES - 0x10000, BIT63, BIT63 - 1};

// correctionField values written into frames as they are
const uint64_t FIXED[] = {0, 1, ONES, ONES - 1, BIT63, BIT63 - 1, 0x0000FFFFFFFFFFFFull, 0xFFFF000000000000ull};

// trailer values of the UDP/IPv6 frames
const int TRAILERS[] = {0xFFFF, 0x0000, 0x1234, 0xFFFE, 0x0001};

// ----------------------------------------------------------------------------
// Frame fields
// ----------------------------------------------------------------------------
bool is_udp4(const FrameLayout& layout) { return layout.name.rfind("udp4", 0) == 0; }

void set_correction(Frame& frame, uint64_t value) {
  write64(frame.bytes, frame_layout(frame.bytes).ptp + 8, value);
  refresh(frame.bytes);
}

// message type, twoStepFlag, correctionField and, where there is one, the IPv6 trailer
Frame variant(const Frame& base, int type, bool two_step, uint64_t correction, int trailer = -1) {
  Frame frame = base;
  std::vector<uint8_t>& bytes = frame.bytes;
  const FrameLayout layout = frame_layout(bytes);
  bytes[layout.ptp] = static_cast<uint8_t>((bytes[layout.ptp] & 0xF0) | type);
  if (two_step) {
    bytes[layout.ptp + 6] |= 0x02;
  } else {
    bytes[layout.ptp + 6] &= static_cast<uint8_t>(~0x02);
  }
  if (trailer >= 0 && layout.trailer >= 0) {
    write16(bytes, static_cast<size_t>(layout.trailer), static_cast<uint16_t>(trailer));
    char suffix[16];
    std::snprintf(suffix, sizeof(suffix), "_t%04x", trailer);
    frame.name += suffix;
  }
  frame.name += "_type" + std::to_string(type) + (two_step ? "_2s" : "_1s");
  write64(bytes, layout.ptp + 8, correction);
  refresh(bytes);
  return frame;
}

Frame find_frame(const std::string& set, const std::string& name) {
  for (const Frame& frame : load_frames(set)) {
    if (frame.name == name) return frame;
  }
  std::fprintf(stderr, "FAIL: frame %s not in set %s\n", name.c_str(), set.c_str());
  std::exit(1);
}

// Base frames by class. Every UDP/IPv6 name starts with udp6_, so the harness also demands a good
// UDP checksum in and out of it.
struct Bases {
  Frame l2, udp4, udp4_zero, udp4_pad, udp6_even, udp6_odd, udp6_hop_odd, udp6_dest_even, vlan_udp6;
  std::vector<const Frame*> all() const {
    return {&l2, &udp4, &udp4_zero, &udp6_even, &udp6_odd, &udp6_hop_odd, &udp6_dest_even, &vlan_udp6};
  }
};

Bases load_bases() {
  Bases bases;
  bases.l2 = find_frame("l2_events", "l2_sync_1s");
  bases.udp4 = find_frame("udp4_events", "udp4_sync_1s");
  bases.udp4_zero = find_frame("udp_checksums", "udp4_csum_zero_sync");
  bases.udp4_pad = find_frame("udp_checksums", "udp4_csum_pad_sync");
  bases.udp6_even = find_frame("udp6_events", "udp6_x2_sync");
  bases.udp6_odd = find_frame("udp6_events", "udp6_x3_sync");
  bases.udp6_hop_odd = find_frame("udp6_events", "udp6_hop_x7_sync");
  bases.udp6_dest_even = find_frame("udp6_events", "udp6_dest_x6_sync");
  bases.vlan_udp6 = find_frame("udp6_events", "udp6_vlan_sc_x3_delay_req");
  return bases;
}

// ----------------------------------------------------------------------------
// Hints, settings and operands
// ----------------------------------------------------------------------------
struct Plan {
  uint32_t hint[2][NUM_PORTS] = {};
  bool random[2][NUM_PORTS] = {};
  std::map<std::tuple<int, int, uint64_t>, uint32_t> placed;  // direction, port, cycle
  Settings settings[2][NUM_PORTS];
  uint64_t tuned = 0;  // frames whose egress operand was set through the hint
};

uint64_t mix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

// random hints with both ends of the range drawn often
uint32_t random_hint(int direction, int port, uint64_t cycle) {
  const uint64_t value = mix((static_cast<uint64_t>(direction) << 60) ^ (static_cast<uint64_t>(port) << 52) ^
                             cycle ^ 0xA817ull);
  const uint32_t high = static_cast<uint32_t>(value >> 32);
  switch (value & 7) {
    case 0: return 0;
    case 1: return HINT_MAX;
    case 2: return high & 0xFF;
    case 3: return HINT_MAX - (high & 0xFF);
    default: return high;
  }
}

std::shared_ptr<Plan> make_plan(Bench& b) {
  auto plan = std::make_shared<Plan>();
  b.hint_source = [plan](const PathState& state, uint64_t cycle, bool) -> uint32_t {
    const int direction = state.ingress ? 1 : 0;
    const auto found = plan->placed.find({direction, state.port, cycle});
    if (found != plan->placed.end()) return found->second;
    if (plan->random[direction][state.port]) return random_hint(direction, state.port, cycle);
    return plan->hint[direction][state.port];
  };
  return plan;
}

// the asymmetry register is shared by both directions, so the egress value is committed for both
void commit_port(Bench& b, Plan& plan, int port, const Settings& tx, Settings rx) {
  rx.asym = tx.asym;
  plan.settings[0][port] = tx;
  plan.settings[1][port] = rx;
  b.commit(port, tx, rx);
}

int64_t asym_value(int32_t asym) {
  const int64_t field = static_cast<int64_t>(static_cast<uint32_t>(asym) & 0x0FFFFFFF);
  return field >= (1 << 27) ? field - (1 << 28) : field;
}

// correctionField change of a type's action for a given operand, modulo 2^64
uint64_t field_delta(const Settings& settings, int type, bool ingress, uint64_t operand) {
  const agr_model::Action& action = settings.actions[type];
  const int op = ingress && action.op == INSERT ? PASS : action.op;
  uint64_t delta = 0;
  if (op == ADD) delta += operand;
  if (op == SUB) delta -= operand;
  if (action.asym) {
    const uint64_t asym = static_cast<uint64_t>(asym_value(settings.asym));
    delta += ingress ? asym : 0 - asym;
  }
  return delta;
}

// Egress operand R + L + H of a start placed `ahead` cycles from now. R comes from the nominal
// increment, so no test that uses it may write the increment.
uint64_t egress_operand(Bench& b, const Plan& plan, int port, uint64_t ahead, bool lane4) {
  const PathState& state = b.path(false, port);
  const uint64_t residence = nominal_residence(b.phc_cycle() + ahead + LATENCY);
  const uint32_t hint = b.hint_of(state, state.cycle + ahead + LATENCY + 1, lane4);
  return residence + (plan.settings[0][port].latency & LATENCY_MAX) + hint;
}

// The ingress follower counter is only near the residence counter, so this operand is a guess within
// a few receive cycles. It serves to land correctionField near a wrap, and the model gets the real one.
uint64_t ingress_operand(Bench& b, const Plan& plan, int port, uint64_t ahead, bool lane4) {
  const PathState& state = b.path(true, port);
  const uint64_t residence = nominal_residence(b.phc_cycle() + ahead);
  const uint32_t hint = b.hint_of(state, state.cycle + ahead, lane4);
  return residence - (plan.settings[1][port].latency & LATENCY_MAX) - hint;
}

// ----------------------------------------------------------------------------
// Sends
// ----------------------------------------------------------------------------
void send_fixed(Bench& b, bool ingress, int port, const Frame& frame, int lane4 = -1) {
  Send send;
  send.frame = frame;
  send.lane4 = lane4;
  b.send(ingress, port, send);
}

// correctionField chosen at the start so that the edited field lands on target
void send_target(Bench& b, const std::shared_ptr<Plan>& plan, bool ingress, int port, const Frame& frame,
                 int type, uint64_t target, int lane4 = -1) {
  Send send;
  send.frame = frame;
  send.frame.name += ingress ? "_near" : "_aim";
  send.lane4 = lane4;
  send.patch = [&b, plan, ingress, port, type, target](Send& self, uint64_t ahead) {
    const bool lane = self.lane4 == 1;
    const uint64_t operand = ingress ? ingress_operand(b, *plan, port, ahead, lane)
                                     : egress_operand(b, *plan, port, ahead, lane);
    set_correction(self.frame, target - field_delta(plan->settings[ingress ? 1 : 0][port], type, ingress, operand));
  };
  b.send(ingress, port, send);
}

// UDP/IPv4 frame whose pad word makes the updated checksum compute to zero, which must leave as 0xFFFF
void send_checksum_zero(Bench& b, const std::shared_ptr<Plan>& plan, int port, const Frame& pad, int type,
                        uint64_t target) {
  Send send;
  send.frame = variant(pad, type, false, 0);
  send.frame.name = "udp4_csum_target_type" + std::to_string(type);
  send.patch = [&b, plan, port, type, target](Send& self, uint64_t ahead) {
    const uint64_t operand = egress_operand(b, *plan, port, ahead, self.lane4 == 1);
    set_correction(self.frame, target - field_delta(plan->settings[0][port], type, false, operand));
    tune_checksum_pad(self.frame.bytes, target);
  };
  b.send(false, port, send);
}

// Egress frame whose operand R + L + H is made exactly `operand` by the hint of its start. The hint
// cannot be negative, so this works only while R + L is below the operand.
void send_tuned(Bench& b, const std::shared_ptr<Plan>& plan, int port, const Frame& frame, uint64_t operand) {
  Send send;
  send.frame = frame;
  send.frame.name += "_tuned";
  send.patch = [&b, plan, port, operand](Send&, uint64_t ahead) {
    const PathState& state = b.path(false, port);
    const uint64_t residence = nominal_residence(b.phc_cycle() + ahead + LATENCY);
    const uint64_t base = residence + (plan->settings[0][port].latency & LATENCY_MAX);
    if (operand < base || operand - base > HINT_MAX) return;
    plan->placed[{0, port, state.cycle + ahead + LATENCY + 1}] = static_cast<uint32_t>(operand - base);
    plan->tuned++;
  };
  b.send(false, port, send);
}

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
void boot(Bench& b) {
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
}

void await_lock(Bench& b) {
  const uint32_t all = ((1u << NUM_PORTS) - 1) << 8;
  b.run_until([&] { return (b.read(REG_PORT_STATUS) & all) == all; }, LOCK_LIMIT);
}

void load_time(Bench& b, uint64_t seconds, uint32_t nanoseconds) {
  b.write(REG_PHC_SEC_HI, static_cast<uint32_t>(seconds >> 32));
  b.write(REG_PHC_SEC_LO, static_cast<uint32_t>(seconds));
  b.write(REG_PHC_NSEC, nanoseconds);
  b.write(REG_PHC_CMD, PHC_LOAD);
  b.run_until([&] { return (b.read(REG_PHC_STATUS) & 1) == 0; }, 2000);
}

// ----------------------------------------------------------------------------
// Independent checks after the run
// ----------------------------------------------------------------------------
// least counts of the cases a test must have produced
struct Needs {
  int add_wrap[2] = {0, 0};   // egress, ingress
  int sub_wrap[2] = {0, 0};
  int asym_wrap = 0;
  int ones_to_zero = 0;
  int zero_to_ones = 0;
  int own_value = 0;
  int trailer_ones = 0;       // UDP/IPv6 frames with trailer 0xFFFF and correctionField written
};

struct Tally {
  int add_wrap[2] = {0, 0};
  int sub_wrap[2] = {0, 0};
  int asym_wrap = 0;
  int ones_to_zero = 0;
  int zero_to_ones = 0;
  int own_value = 0;
  int trailer_ones = 0;
  int written = 0;
};

// correctionField out against C + delta recomputed here from the field in, the operand and the asymmetry
void check_fields(Bench& b, Tally& tally) {
  int wrong = 0;
  for (const TimeRecord& record : b.time_records) {
    if (!record.written) continue;
    tally.written++;
    const int direction = record.ingress ? 1 : 0;
    uint64_t expected = record.field_in;
    if (record.op == ADD) expected += record.operand;
    if (record.op == SUB) expected -= record.operand;
    const uint64_t before_asym = expected;
    expected += static_cast<uint64_t>(record.asym);

    // wraps of the 64-bit field
    if (record.op == ADD && before_asym < record.field_in) tally.add_wrap[direction]++;
    if (record.op == SUB && record.field_in < record.operand) tally.sub_wrap[direction]++;
    if (record.asym > 0 && expected < before_asym) tally.asym_wrap++;
    if (record.asym < 0 && expected > before_asym) tally.asym_wrap++;
    if (record.field_in == ONES && expected == 0) tally.ones_to_zero++;
    if (record.field_in == 0 && expected == ONES) tally.zero_to_ones++;
    if (expected == record.field_in) tally.own_value++;
    if (record.name.find("_tffff") != std::string::npos) tally.trailer_ones++;

    if (record.field_out != expected && ++wrong <= REPORTED) {
      char text[400];
      std::snprintf(text, sizeof(text),
                    "%s%d frame '%s': correctionField 0x%016llx op %d operand 0x%016llx asymmetry term %lld "
                    "(latency 0x%06llx, hint 0x%08llx) left as 0x%016llx, expected 0x%016llx",
                    record.ingress ? "rx" : "tx", record.port, record.name.c_str(),
                    static_cast<unsigned long long>(record.field_in), record.op,
                    static_cast<unsigned long long>(record.operand), static_cast<long long>(record.asym),
                    static_cast<unsigned long long>(record.latency), static_cast<unsigned long long>(record.hint),
                    static_cast<unsigned long long>(record.field_out), static_cast<unsigned long long>(expected));
      b.fail(text);
    }
  }
  if (wrong > REPORTED) b.fail(std::to_string(wrong) + " correctionField values differ in all");
}

// UDP checksum and FCS status of every frame out against its status in, recomputed here
void check_status(Bench& b, int* checked, int* udp_frames) {
  int wrong = 0;
  for (int index = 0; index < NUM_PATHS; ++index) {
    const bool ingress = index >= NUM_PORTS;
    const PathState& state = b.path(ingress, index % NUM_PORTS);
    size_t seen = 0;
    for (const Segment& segment : state.segments) {
      const auto frames_in = split_frames(segment.in);
      std::vector<Word> shifted;
      for (size_t k = LATENCY; k < segment.out.size(); ++k) shifted.push_back(segment.out[k]);
      const auto frames_out = split_frames(shifted);
      size_t next = 0;
      for (const FrameView& in : frames_in) {
        while (next < frames_out.size() && frames_out[next].start_index < in.start_index) next++;
        if (next >= frames_out.size() || frames_out[next].start_index != in.start_index) continue;
        const FrameView& out = frames_out[next];
        if (!in.terminated || !out.terminated || out.bytes.size() != in.bytes.size()) continue;
        seen++;
        (*checked)++;
        bool control = false;
        for (size_t k = 0; k < in.bytes.size(); ++k) control = control || in.control[k] || out.control[k];
        if (control) continue;

        std::string problem;
        if (fcs_good(out.bytes) != fcs_good(in.bytes)) problem = "FCS status changed";
        const FrameLayout layout = frame_layout(in.bytes);
        if ((is_udp4(layout) || is_udp6(layout)) && !layout.name.empty()) {
          (*udp_frames)++;
          const int status_in = udp_status(in.bytes), status_out = udp_status(out.bytes);
          if (status_in != status_out) {
            char text[120];
            std::snprintf(text, sizeof(text), "UDP checksum status %d in, %d out (0 none, 1 good, 2 bad)",
                          status_in, status_out);
            problem += problem.empty() ? text : std::string(", ") + text;
          }
        }
        if (!problem.empty() && ++wrong <= REPORTED) {
          std::string name = "?";
          for (const StartInfo& start : segment.starts) {
            if (start.index == in.start_index) name = start.name;
          }
          b.fail(state.name + " frame '" + name + "' entered at " + std::to_string(segment.time[in.start_index]) +
                 " ps: " + problem);
        }
      }
    }
    if (seen < state.sends.size()) {
      b.fail(state.name + ": " + std::to_string(seen) + " complete frames left of " +
             std::to_string(state.sends.size()) + " sent");
    }
  }
  if (wrong > REPORTED) b.fail(std::to_string(wrong) + " frames changed their FCS or UDP status in all");
}

void require(Bench& b, const char* what, int seen, int needed) {
  if (seen < needed) {
    b.fail(std::string("stimulus: ") + what + " seen " + std::to_string(seen) + " times, at least " +
           std::to_string(needed) + " needed");
  }
}

void add_checks(Bench& b, const Needs& needs, const std::shared_ptr<Plan>& plan, uint64_t tuned_needed = 0) {
  b.final_checks.push_back([&b, needs, plan, tuned_needed] {
    Tally tally;
    check_fields(b, tally);
    int frames = 0, udp_frames = 0;
    check_status(b, &frames, &udp_frames);
    std::printf("%s: %d frames checked against the model, %d with correctionField written, %d UDP checksums "
                "recomputed; wraps: add %d/%d, subtract %d/%d (egress/ingress), asymmetry %d; ones to zero %d, "
                "zero to ones %d, own value %d, trailer 0xffff %d, hint-tuned %llu\n",
                b.test_name.c_str(), frames, tally.written, udp_frames, tally.add_wrap[0], tally.add_wrap[1],
                tally.sub_wrap[0], tally.sub_wrap[1], tally.asym_wrap, tally.ones_to_zero, tally.zero_to_ones,
                tally.own_value, tally.trailer_ones, static_cast<unsigned long long>(plan->tuned));
    require(b, "egress add that wraps", tally.add_wrap[0], needs.add_wrap[0]);
    require(b, "ingress add that wraps", tally.add_wrap[1], needs.add_wrap[1]);
    require(b, "egress subtract that wraps", tally.sub_wrap[0], needs.sub_wrap[0]);
    require(b, "ingress subtract that wraps", tally.sub_wrap[1], needs.sub_wrap[1]);
    require(b, "asymmetry that wraps", tally.asym_wrap, needs.asym_wrap);
    require(b, "correctionField all ones to zero", tally.ones_to_zero, needs.ones_to_zero);
    require(b, "correctionField zero to all ones", tally.zero_to_ones, needs.zero_to_ones);
    require(b, "correctionField written with its own value", tally.own_value, needs.own_value);
    require(b, "trailer 0xffff with correctionField written", tally.trailer_ones, needs.trailer_ones);
    require(b, "egress operand set through the hint", static_cast<int>(plan->tuned), static_cast<int>(tuned_needed));
  });
}

// ----------------------------------------------------------------------------
// Wraps near 2^64
// ----------------------------------------------------------------------------
// Egress and ingress types 0 to 3 add, subtract, add with ASYM and subtract with ASYM (ingress in
// another order), with the asymmetry at both ends of its range, on every port's own hint and latency.
void test_wrap(Bench& b, const std::vector<const Frame*>& classes, const Frame* pad) {
  boot(b);
  auto plan = make_plan(b);
  const uint32_t tx_hint[4] = {0, HINT_MAX, 0, 0x80000000};
  const uint32_t rx_hint[4] = {HINT_MAX, 0, 0, 0x7FFFFFFF};
  const uint32_t tx_latency[4] = {LATENCY_MAX, 0, LATENCY_MAX, 0x123456};
  const uint32_t rx_latency[4] = {0, LATENCY_MAX, LATENCY_MAX, 0x00ABCD};
  for (int port = 0; port < NUM_PORTS; ++port) {
    plan->hint[0][port] = tx_hint[port % 4];
    plan->hint[1][port] = rx_hint[port % 4];
    plan->random[0][port] = plan->random[1][port] = port % 4 == 2;
  }

  bool locked = false;
  for (const int32_t asym : {ASYM_MAX, ASYM_MIN}) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      commit_port(b, *plan, port, per_type(tx_latency[port % 4], asym, {ADD, SUB, ADD, SUB}, 0b1100),
                  per_type(rx_latency[port % 4], asym, {SUB, ADD, ADD, SUB}, 0b0110));
    }
    if (!locked) await_lock(b);
    locked = true;

    for (int port = 0; port < NUM_PORTS; ++port) {
      for (const Frame* base : classes) {
        for (int type = 0; type < 4; ++type) {
          for (int ingress = 0; ingress < 2; ++ingress) {
            int lane = 0;
            for (const uint64_t target : TARGETS) {
              const Frame frame = variant(*base, type, type & 1, 0, TRAILERS[(lane + type) % 5]);
              send_target(b, plan, ingress != 0, port, frame, type, target, lane % 2);
              lane++;
            }
            for (const uint64_t value : FIXED) send_fixed(b, ingress != 0, port, variant(*base, type, false, value), lane++ % 2);
          }
        }
      }
      if (pad) {
        for (const uint64_t target : {uint64_t{0}, ONES, uint64_t{1}, BIT63}) {
          for (int type = 0; type < 4; ++type) send_checksum_zero(b, plan, port, *pad, type, target);
        }
      }
    }
    b.quiesce();
  }
  b.read_counters();

  Needs needs;
  needs.add_wrap[0] = needs.add_wrap[1] = needs.sub_wrap[0] = needs.sub_wrap[1] = 4;
  needs.asym_wrap = 4;
  if (classes.front()->name.rfind("udp6_", 0) == 0) needs.trailer_ones = 8;
  add_checks(b, needs, plan);
}

void test_wrap_l2(Bench& b) {
  const Bases bases = load_bases();
  test_wrap(b, {&bases.l2}, nullptr);
}

void test_wrap_udp4(Bench& b) {
  const Bases bases = load_bases();
  test_wrap(b, {&bases.udp4, &bases.udp4_zero}, &bases.udp4_pad);
}

void test_wrap_udp6(Bench& b) {
  const Bases bases = load_bases();
  test_wrap(b, {&bases.udp6_even, &bases.udp6_odd, &bases.udp6_hop_odd, &bases.udp6_dest_even, &bases.vlan_udp6},
            nullptr);
}

// ----------------------------------------------------------------------------
// All ones to zero, and a field written with its own value
// ----------------------------------------------------------------------------
std::vector<Frame> ones_frames(const Bases& bases, int type, uint64_t correction) {
  std::vector<Frame> frames;
  for (const Frame* base : {&bases.l2, &bases.udp4, &bases.udp4_zero}) {
    frames.push_back(variant(*base, type, false, correction));
  }
  for (const Frame* base : {&bases.udp6_even, &bases.udp6_odd, &bases.udp6_hop_odd, &bases.udp6_dest_even}) {
    for (const int trailer : TRAILERS) frames.push_back(variant(*base, type, type == 0, correction, trailer));
  }
  return frames;
}

void test_ones(Bench& b) {
  boot(b);
  const Bases bases = load_bases();
  auto plan = make_plan(b);

  // Right after reset R is still below 2^27, so the hint can make the egress operand equal to the
  // asymmetry plus one, or to the asymmetry itself. Port 0 adds with A = 2^27 - 1 and port 1
  // subtracts with A = -2^27.
  const Settings pass = per_type(0, 0, {PASS, PASS, PASS, PASS}, 0);
  commit_port(b, *plan, 0, per_type(0, ASYM_MAX, {ADD, ADD, ADD, ADD}, 0b1111), pass);
  if (NUM_PORTS > 1) commit_port(b, *plan, 1, per_type(0, ASYM_MIN, {SUB, SUB, SUB, SUB}, 0b1111), pass);
  std::printf("%s: residence counter 0x%llx when the early frames are queued\n", b.test_name.c_str(),
              static_cast<unsigned long long>(nominal_residence(b.phc_cycle())));
  const uint64_t one_more[2] = {static_cast<uint64_t>(ASYM_MAX) + 1, (1ull << 27) - 1};
  const uint64_t same[2] = {static_cast<uint64_t>(ASYM_MAX), 1ull << 27};
  for (int port = 0; port < std::min(NUM_PORTS, 2); ++port) {
    for (const Frame& frame : ones_frames(bases, port * 2, ONES)) send_tuned(b, plan, port, frame, one_more[port]);
    for (const Frame& frame : ones_frames(bases, port * 2 + 1, 0x0123456789ABCDEFull)) {
      send_tuned(b, plan, port, frame, same[port]);
    }
  }
  b.quiesce();

  // Pass with ASYM: A = 1 takes ingress from all ones to zero and egress from zero to all ones,
  // A = -1 the reverse, and A = 0 writes every field with its own value.
  for (int port = 0; port < NUM_PORTS; ++port) {
    plan->hint[0][port] = port % 2 ? HINT_MAX : 0;
    plan->hint[1][port] = port % 2 ? 0 : HINT_MAX;
  }
  for (const int32_t asym : {1, -1, 0}) {
    const Settings both = per_type(0x345, asym, {PASS, PASS, PASS, PASS}, 0b1111);
    for (int port = 0; port < NUM_PORTS; ++port) commit_port(b, *plan, port, both, both);
    const uint64_t ingress_value = asym == 1 ? ONES : asym == -1 ? 0 : 0x8000000000000001ull;
    const uint64_t egress_value = asym == 1 ? 0 : asym == -1 ? ONES : ONES;
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (int type = 0; type < 4; ++type) {
        int lane = port & 1;
        for (const Frame& frame : ones_frames(bases, type, egress_value)) send_fixed(b, false, port, frame, lane ^= 1);
        for (const Frame& frame : ones_frames(bases, type, ingress_value)) send_fixed(b, true, port, frame, lane ^= 1);
        if (asym == 0) {
          for (const Frame& frame : ones_frames(bases, type, 0)) send_fixed(b, port % 2 == 0, port, frame, lane ^= 1);
        }
      }
    }
    b.quiesce();
  }
  b.read_counters();

  Needs needs;
  needs.ones_to_zero = 4 * NUM_PORTS;
  needs.zero_to_ones = 4 * NUM_PORTS;
  needs.own_value = 8 * NUM_PORTS;
  needs.trailer_ones = 4 * NUM_PORTS;
  add_checks(b, needs, plan, NUM_PORTS > 1 ? 20 : 10);
}

// ----------------------------------------------------------------------------
// Egress insert
// ----------------------------------------------------------------------------
// Each port has its own hint and latency at the ends of their ranges. Every load puts a second
// rollover into the traffic for one pair of ports, where T + L + H crosses the second.
void test_insert(Bench& b) {
  boot(b);
  const Bases bases = load_bases();
  auto plan = make_plan(b);
  const uint32_t hints[4] = {0, HINT_MAX, 0, HINT_MAX};
  const uint32_t latencies[4] = {LATENCY_MAX, LATENCY_MAX, 0, 0};
  const int32_t asyms[4] = {ASYM_MIN, ASYM_MAX, ASYM_MAX, ASYM_MIN};
  for (int port = 0; port < NUM_PORTS; ++port) {
    plan->hint[0][port] = hints[port % 4];
    plan->hint[1][port] = hints[(port + 1) % 4];
    commit_port(b, *plan, port, per_type(latencies[port % 4], asyms[port % 4], {INSERT, INSERT, INSERT, INSERT}, 0b1010),
                per_type(0, 0, {PASS, PASS, PASS, PASS}, 0));
  }

  // L + H is 0, 2^24 - 1, 2^32 - 1 or 2^32 + 2^24 - 2 units (0, 256 ns, 65,536 ns, 65,792 ns)
  struct Load {
    uint64_t seconds;
    uint32_t nanoseconds;
  };
  const Load loads[] = {
      {0x000012345678ull, 999998900},              // L + H of 0 and 256 ns cross the second
      {0xFFFFFFFFFFFFull, 1000000000 - 65792 - 400},  // 65,792 ns and then 65,536 ns cross, seconds wrap
      {0xFFFFFFFFFFFEull, 999999999},              // every port crosses at once
  };
  const std::vector<const Frame*> classes = {&bases.l2, &bases.udp4, &bases.udp4_zero, &bases.udp6_even,
                                             &bases.udp6_odd, &bases.vlan_udp6};
  const uint64_t values[] = {0, ONES, BIT63, 0x00000001FFFFFFFFull};
  for (const Load& load : loads) {
    load_time(b, load.seconds, load.nanoseconds);
    for (int port = 0; port < NUM_PORTS; ++port) {
      int count = 0;
      for (int round = 0; round < 2; ++round) {
        for (const Frame* base : classes) {
          for (int type = 0; type < 4; ++type) {
            for (const bool two_step : {false, true}) {
              send_fixed(b, false, port, variant(*base, type, two_step, values[count % 4]), count & 1);
              count++;
            }
          }
        }
      }
    }
    b.quiesce();
    b.write(REG_PHC_CMD, PHC_CAPTURE);
    b.read(REG_PHC_SEC_HI);
    b.read(REG_PHC_SEC_LO);
    b.read(REG_PHC_NSEC);
  }
  b.read_counters();

  // Every inserted frame leaves with twoStepFlag clear. The seconds written show whether the loads
  // put a rollover into each port's traffic: both seconds of the first load on the ports whose L + H
  // is below 1 us, and the 48-bit wrap to zero on the ports whose hint is 0xFFFFFFFF.
  b.final_checks.push_back([&b] {
    int inserted = 0, set = 0;
    for (int port = 0; port < NUM_PORTS; ++port) {
      const PathState& state = b.path(false, port);
      std::map<uint64_t, int> seconds;
      for (const Segment& segment : state.segments) {
        std::vector<Word> shifted;
        for (size_t k = LATENCY; k < segment.out.size(); ++k) shifted.push_back(segment.out[k]);
        for (const FrameView& frame : split_frames(shifted)) {
          const FrameLayout layout = frame_layout(frame.bytes);
          if (layout.name.empty() || !frame.terminated || frame.bytes.size() < layout.ptp + 44) continue;
          inserted++;
          if (frame.bytes[layout.ptp + 6] & 0x02) set++;
          uint64_t value = 0;
          for (int k = 0; k < 6; ++k) value = (value << 8) | frame.bytes[layout.ptp + 34 + k];
          seconds[value]++;
        }
      }
      const bool short_offset = port % 2 == 0;
      const bool crossed = short_offset ? seconds.count(0x000012345678ull) && seconds.count(0x000012345679ull)
                                        : seconds.count(0xFFFFFFFFFFFFull) && seconds.count(0);
      std::printf("%s: port %d wrote %zu distinct seconds\n", b.test_name.c_str(), port, seconds.size());
      if (!crossed) b.fail("tx" + std::to_string(port) + ": no second rollover inside the inserted frames");
    }
    std::printf("%s: %d egress frames inserted\n", b.test_name.c_str(), inserted);
    if (inserted == 0) b.fail("no inserted egress frame seen");
    if (set) b.fail(std::to_string(set) + " inserted frames left with twoStepFlag set");
  });
  add_checks(b, Needs{}, plan);
}

// ----------------------------------------------------------------------------
// Random sweeps
// ----------------------------------------------------------------------------
uint64_t random_correction(std::mt19937& rng) {
  std::uniform_int_distribution<uint64_t> any;
  const uint64_t value = any(rng);
  switch (rng() % 6) {
    case 0: return value & 0xFFFFFFFFFull;                  // low end
    case 1: return ~(value & 0xFFFFFFFFFull);               // high end
    case 2: return (BIT63 - (1ull << 35)) + (value & 0xFFFFFFFFFull);  // middle, around 2^63
    case 3: return value & 0xF;                             // next to zero
    case 4: return ~(value & 0xF);                          // next to all ones
    default: return value;
  }
}

int32_t random_asym(std::mt19937& rng) {
  switch (rng() % 6) {
    case 0: return ASYM_MAX;
    case 1: return ASYM_MIN;
    case 2: return static_cast<int32_t>(rng() % 3) - 1;
    default: return static_cast<int32_t>(rng() << 4) >> 4;
  }
}

uint32_t random_latency(std::mt19937& rng) {
  switch (rng() % 4) {
    case 0: return LATENCY_MAX;
    case 1: return 0;
    default: return rng() & LATENCY_MAX;
  }
}

Settings random_settings(std::mt19937& rng, int32_t asym, bool ingress) {
  Settings settings;
  settings.latency = random_latency(rng);
  settings.asym = asym;
  for (auto& action : settings.actions) {
    action.op = static_cast<int>(rng() % 4);
    if (ingress && action.op == INSERT && (rng() & 1)) action.op = rng() & 1 ? ADD : SUB;
    action.asym = rng() & 1;
  }
  return settings;
}

void test_random(Bench& b) {
  boot(b);
  const Bases bases = load_bases();
  auto plan = make_plan(b);
  for (int port = 0; port < NUM_PORTS; ++port) plan->random[0][port] = plan->random[1][port] = true;
  std::vector<const Frame*> classes = bases.all();
  classes.push_back(&bases.udp4_pad);

  bool locked = false;
  for (int phase = 0; phase < 4; ++phase) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      const int32_t asym = random_asym(b.rng);
      commit_port(b, *plan, port, random_settings(b.rng, asym, false), random_settings(b.rng, asym, true));
    }
    if (!locked) await_lock(b);
    locked = true;

    TrafficPlan traffic;
    traffic.lane = Lane::RANDOM;
    traffic.random_gap = 24;
    for (int port = 0; port < NUM_PORTS; ++port) {
      b.path(false, port).plan = traffic;
      b.path(true, port).plan = traffic;
      for (int ingress = 0; ingress < 2; ++ingress) {
        for (int k = 0; k < 120; ++k) {
          const Frame& base = *classes[b.rng() % classes.size()];
          const int type = static_cast<int>(b.rng() % 4);
          const bool two_step = b.rng() & 1;
          const int trailer = b.rng() % 3 == 0 ? TRAILERS[b.rng() % 5] : static_cast<int>(b.rng() & 0xFFFF);
          Frame frame = variant(base, type, two_step, random_correction(b.rng), trailer);
          if (b.rng() % 4 == 0) {
            const uint64_t target = random_correction(b.rng) & 0xFF;
            send_target(b, plan, ingress != 0, port, frame, type, b.rng() & 1 ? target : ~target);
          } else {
            send_fixed(b, ingress != 0, port, frame);
          }
        }
      }
    }
    b.quiesce();
  }
  b.read_counters();

  Needs needs;
  needs.add_wrap[0] = needs.add_wrap[1] = needs.sub_wrap[0] = needs.sub_wrap[1] = 2;
  needs.asym_wrap = 2;
  add_checks(b, needs, plan);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
const RegisterTest tests[] = {
    {"arith_wrap_l2", test_wrap_l2},
    {"arith_wrap_udp4", test_wrap_udp4},
    {"arith_wrap_udp6", test_wrap_udp6},
    {"arith_ones", test_ones},
    {"arith_insert", test_insert},
    {"arith_random_1", test_random, 11},
    {"arith_random_2", test_random, 12},
    {"arith_random_3", test_random, 13},
};

}  // namespace
