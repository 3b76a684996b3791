// ============================================================================
// tests_sweep.cpp: field placement, length, time and checksum sweeps
// ============================================================================
#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_bytes.h"
#include "steps.h"

using namespace bench;
using namespace frame_bytes;

namespace {

constexpr uint32_t SECOND_NS = 1000000000;
constexpr int REPORTED = 8;

// ----------------------------------------------------------------------------
// Frame bytes
// ----------------------------------------------------------------------------
uint64_t get_bytes(const std::vector<uint8_t>& bytes, size_t at, int count) {
  uint64_t value = 0;
  for (int k = 0; k < count; ++k) value = (value << 8) | bytes[at + k];
  return value;
}

// messageType, correctionField, twoStepFlag and, where there is one, the IPv6 trailer
Frame retype(const Frame& base, int type, uint64_t correction, int trailer = -1, bool two_step = false) {
  Frame frame = base;
  std::vector<uint8_t>& bytes = frame.bytes;
  const FrameLayout layout = frame_layout(bytes);
  bytes[layout.ptp] = static_cast<uint8_t>((bytes[layout.ptp] & 0xF0) | type);
  bytes[layout.ptp + 6] = static_cast<uint8_t>((bytes[layout.ptp + 6] & ~0x02) | (two_step ? 0x02 : 0));
  write64(bytes, layout.ptp + 8, correction);
  if (trailer >= 0 && layout.trailer >= 0) {
    write16(bytes, static_cast<size_t>(layout.trailer), static_cast<uint16_t>(trailer));
    char suffix[16];
    std::snprintf(suffix, sizeof(suffix), "_t%04x", trailer);
    frame.name += suffix;
  }
  frame.name += "_type" + std::to_string(type) + (two_step ? "_2s" : "");
  refresh(bytes);
  return frame;
}

Frame named(const std::string& set, const std::string& name) {
  const auto frames = load_frames(set);
  const auto found = std::find_if(frames.begin(), frames.end(), [&](const Frame& frame) { return frame.name == name; });
  if (found != frames.end()) return *found;
  std::fprintf(stderr, "FAIL: no frame %s in set %s\n", name.c_str(), set.c_str());
  std::exit(1);
}

// ----------------------------------------------------------------------------
// Actions
// ----------------------------------------------------------------------------
// decoded action of a frame, carried in its name after '|'
std::string label(const Settings& settings, int type, bool ingress) {
  const agr_model::Action& action = settings.actions[type];
  const int op = ingress && action.op == INSERT ? PASS : action.op;
  std::string text = op == ADD ? "add" : op == SUB ? "sub" : op == INSERT ? "insert" : "pass";
  if (action.asym) text += settings.asym ? "+asym" : "+asym0";
  if (action.enqueue) text += "+queue";
  return text;
}

// a field written with its own value (ASYM with an asymmetry of zero) is not counted as changed
bool writes_field(const std::string& action) {
  const size_t asym = action.find("+asym");
  const bool nonzero = asym != std::string::npos && action.compare(asym, 6, "+asym0") != 0;
  return action.rfind("add", 0) == 0 || action.rfind("sub", 0) == 0 || nonzero;
}

std::string action_of(const std::string& name) {
  const size_t bar = name.find('|');
  return bar == std::string::npos ? "" : name.substr(bar + 1);
}

std::string stem_of(const std::string& name) {
  const size_t bar = name.find('|');
  std::string stem = name.substr(0, bar);
  const size_t type = stem.rfind("_type");
  if (type != std::string::npos) stem = stem.substr(0, type);
  const size_t trailer = stem.rfind("_t");
  if (trailer != std::string::npos && stem.size() == trailer + 6) stem = stem.substr(0, trailer);
  return stem;
}

// Both directions of a port carry the egress asymmetry, because the register is shared.
struct Ports {
  Settings tx[NUM_PORTS], rx[NUM_PORTS];
};

void commit_both(Bench& b, Ports& ports, int port, const Settings& tx, Settings rx) {
  rx.asym = tx.asym;
  ports.tx[port] = tx;
  ports.rx[port] = rx;
  b.commit(port, tx, rx);
}

void send_as(Bench& b, const Ports& ports, bool ingress, int port, Frame frame, int lane4, int gap = 0) {
  const int type = frame.bytes[frame_layout(frame.bytes).ptp] & 0xF;
  frame.name += "|" + (type < 4 ? label(ingress ? ports.rx[port] : ports.tx[port], type, ingress) : "general");
  Send send;
  send.frame = frame;
  send.lane4 = lane4;
  send.extra_gap = gap;
  b.send(ingress, port, send);
}

// ----------------------------------------------------------------------------
// Hints
// ----------------------------------------------------------------------------
uint64_t mix(uint64_t value) {
  const uint64_t first = (value ^ (value >> 33)) * 0xFF51AFD7ED558CCDull;
  const uint64_t second = (first ^ (first >> 33)) * 0xC4CEB9FE1A85EC53ull;
  return second ^ (second >> 33);
}

const uint32_t EDGE_HINTS[] = {0, 1, HINT_MAX - 1, HINT_MAX, 0x80000000, 0x7FFFFFFF};

// hint class of a value: its index in EDGE_HINTS, or 6 for any other
int hint_class(uint32_t hint) {
  for (int k = 0; k < 6; ++k) {
    if (EDGE_HINTS[k] == hint) return k;
  }
  return 6;
}

struct Hints {
  int mode[2][NUM_PORTS] = {};   // 0 fixed, 1 edge values, 2 random below `span`
  uint32_t fixed[2][NUM_PORTS] = {};
  uint32_t span = 1;
};

std::shared_ptr<Hints> drive_hints(Bench& b) {
  auto hints = std::make_shared<Hints>();
  b.hint_source = [hints](const PathState& state, uint64_t cycle, bool) -> uint32_t {
    const int direction = state.ingress ? 1 : 0;
    const uint64_t draw = mix((static_cast<uint64_t>(direction) << 62) ^ (static_cast<uint64_t>(state.port) << 56) ^ cycle);
    switch (hints->mode[direction][state.port]) {
      case 1: return EDGE_HINTS[draw % 6];
      case 2: return static_cast<uint32_t>((draw >> 8) % hints->span);
      default: return hints->fixed[direction][state.port];
    }
  };
  return hints;
}

// ----------------------------------------------------------------------------
// Frames as they left
// ----------------------------------------------------------------------------
struct Seen {
  std::string name;
  bool ingress = false;
  int port = 0;
  bool lane4 = false;
  FrameLayout layout;
  std::vector<uint8_t> in, out;
  bool control = false;      // a control character in or out
  bool error_last = false;   // the error character took the last FCS byte
  const Segment* segment = nullptr;
  size_t start = 0;          // start word index in the segment
};

std::vector<Seen> frames_seen(Bench& b, int* missing) {
  std::vector<Seen> seen;
  *missing = 0;
  for (int index = 0; index < NUM_PATHS; ++index) {
    const bool ingress = index >= NUM_PORTS;
    const PathState& state = b.path(ingress, index % NUM_PORTS);
    size_t count = 0;
    for (const Segment& segment : state.segments) {
      std::vector<Word> shifted(segment.out.begin() + std::min(segment.out.size(), size_t{LATENCY}), segment.out.end());
      const auto outs = split_frames(shifted);
      size_t next = 0;
      for (const FrameView& in : split_frames(segment.in)) {
        while (next < outs.size() && outs[next].start_index < in.start_index) next++;
        if (next >= outs.size() || outs[next].start_index != in.start_index) continue;
        const FrameView& out = outs[next];
        if (!in.terminated || !out.terminated || out.bytes.size() != in.bytes.size()) continue;
        Seen frame;
        for (const StartInfo& start : segment.starts) {
          if (start.index == in.start_index) frame.name = start.name;
        }
        frame.ingress = ingress;
        frame.port = state.port;
        frame.lane4 = in.lane4;
        frame.layout = frame_layout(in.bytes);
        frame.in = in.bytes;
        frame.out = out.bytes;
        for (size_t k = 0; k < in.bytes.size(); ++k) {
          frame.control = frame.control || in.control[k] || (out.control[k] && k + 1 < in.bytes.size());
        }
        frame.error_last = out.control.back() && out.bytes.back() == 0xFE;
        frame.segment = &segment;
        frame.start = in.start_index;
        seen.push_back(frame);
        count++;
      }
    }
    *missing += static_cast<int>(state.sends.size() - std::min(state.sends.size(), count));
  }
  return seen;
}

// ----------------------------------------------------------------------------
// Checks after the run
// ----------------------------------------------------------------------------
using steps::Findings;

bool trailer_usable(const Seen& frame) {
  return frame.layout.trailer >= 0 && frame.layout.trailer + 1 + (frame.lane4 ? 4 : 0) <= 2047;
}

// Inserted time of day, T + L + H rounded to the nanosecond, with the second carried modulo 2^48
uint64_t inserted_time(const agr_model::Sample& point) {
  const uint64_t offset = (point.settings.latency & LATENCY_MAX) + static_cast<uint64_t>(point.hint);
  const uint64_t sum = point.tod.frac + (offset << 16) + (1ull << 31);
  uint64_t nanoseconds = point.tod.nsec + (sum >> 32);
  uint64_t seconds = point.tod.sec;
  if (nanoseconds >= SECOND_NS) {
    nanoseconds -= SECOND_NS;
    seconds = (seconds + 1) & 0xFFFFFFFFFFFFull;
  }
  return seconds << 32 | nanoseconds;
}

// frames checked and edited, and the keys of the edited ones
struct Summary {
  int checked = 0, edited = 0, unchanged = 0, inserted = 0;
  std::map<std::string, int> keys;
};

// Rules checked on every frame without the model: FCS and UDP checksum status kept, a field written
// where the action demands it, and nothing changed where it does not.
Summary check_rules(Bench& b, const std::function<std::string(const Seen&)>& key) {
  Summary summary;
  int missing = 0;
  const auto frames = frames_seen(b, &missing);
  if (missing) b.fail(std::to_string(missing) + " frames sent did not leave whole");
  Findings findings(b, REPORTED);
  for (const Seen& frame : frames) {
    summary.checked++;
    const std::string where = std::string(frame.ingress ? "rx" : "tx") + std::to_string(frame.port) + " '" +
                              frame.name + "' lane " + (frame.lane4 ? "4" : "0") + ": ";
    if (frame.control) {
      findings.add(where + "control character where none was sent or allowed");
      continue;
    }
    const std::string action = action_of(frame.name);
    const bool candidate = !frame.layout.name.empty() && frame.in.size() >= 64 && (frame.in[frame.layout.ptp] & 0xF) < 4;
    const bool udp6_dropped = is_udp6(frame.layout) && !trailer_usable(frame);
    const bool field = candidate && writes_field(action) && !udp6_dropped;
    const bool insert = candidate && action.rfind("insert", 0) == 0 && !frame.ingress && !udp6_dropped;
    const bool error = frame.ingress && candidate && udp6_dropped &&
                       (action.rfind("add", 0) == 0 || action.rfind("sub", 0) == 0);

    if (error != frame.error_last) findings.add(where + (error ? "no error character" : "error character"));
    if (fcs_good(frame.in) != fcs_good(frame.out) && !frame.error_last) findings.add(where + "FCS status changed");
    if (udp_status(frame.in) != udp_status(frame.out)) {
      findings.add(where + "UDP checksum status " + std::to_string(udp_status(frame.in)) + " in, " +
                   std::to_string(udp_status(frame.out)) + " out");
    }
    if (!field && !insert) {
      // An IPv6 trailer of 0xFFFF becomes 0x0000 when a field is written with its own value, and
      // the FCS follows it.
      std::vector<uint8_t> in = frame.in, out = frame.out;
      const size_t body = in.size() - 4;
      const long trailer = frame.layout.trailer;
      const bool own = action.find("+asym0") != std::string::npos && trailer >= 0 && read16(in, trailer) == 0xFFFF &&
                       read16(out, trailer) == 0x0000;
      if (own || frame.error_last) {
        in.resize(body);
        out.resize(body);
      }
      if (own) write16(out, static_cast<size_t>(trailer), 0xFFFF);
      if (in != out) findings.add(where + "changed although the action writes no field");
      summary.unchanged++;
      continue;
    }
    const size_t ptp = frame.layout.ptp;
    const bool corr_changed = get_bytes(frame.in, ptp + 8, 8) != get_bytes(frame.out, ptp + 8, 8);
    const bool origin_changed = get_bytes(frame.in, ptp + 34, 8) != get_bytes(frame.out, ptp + 34, 8) ||
                                get_bytes(frame.in, ptp + 42, 2) != get_bytes(frame.out, ptp + 42, 2);
    if (insert && ((frame.out[ptp + 6] & 0x02) || get_bytes(frame.out, ptp + 40, 4) >= SECOND_NS)) {
      findings.add(where + "insert left twoStepFlag set or nanoseconds not below 10^9");
    }
    if (insert) {
      const agr_model::Sample point = b.frame_sample(b.path(false, frame.port), *frame.segment, frame.start);
      const uint64_t expected = inserted_time(point);
      const uint64_t written = get_bytes(frame.out, ptp + 34, 10);
      if (written != expected) {
        char text[160];
        std::snprintf(text, sizeof(text), "originTimestamp %012llx s %u ns, expected %012llx s %u ns",
                      static_cast<unsigned long long>(written >> 32), static_cast<unsigned>(written),
                      static_cast<unsigned long long>(expected >> 32), static_cast<unsigned>(expected));
        findings.add(where + text);
      }
    }
    if (field && !corr_changed) findings.add(where + "correctionField not changed");
    if (insert) summary.inserted++;
    if ((field && corr_changed) || (insert && origin_changed)) {
      summary.edited++;
      summary.keys[key(frame)]++;
    }
  }
  return summary;
}

// every written correctionField equals C + operand terms, recomputed here modulo 2^64
int check_fields(Bench& b) {
  Findings findings(b, REPORTED);
  int written = 0;
  for (const TimeRecord& record : b.time_records) {
    if (!record.written) continue;
    written++;
    uint64_t expected = record.field_in + static_cast<uint64_t>(record.asym);
    if (record.op == ADD) expected += record.operand;
    if (record.op == SUB) expected -= record.operand;
    if (record.field_out != expected) {
      char text[300];
      std::snprintf(text, sizeof(text), "%s%d '%s': correctionField 0x%016llx op %d operand 0x%016llx asymmetry %lld "
                    "left as 0x%016llx, expected 0x%016llx", record.ingress ? "rx" : "tx", record.port,
                    record.name.c_str(), static_cast<unsigned long long>(record.field_in), record.op,
                    static_cast<unsigned long long>(record.operand), static_cast<long long>(record.asym),
                    static_cast<unsigned long long>(record.field_out), static_cast<unsigned long long>(expected));
      findings.add(text);
    }
  }
  return written;
}

// Every key of `wanted` must have at least one edit seen.
void require_keys(Bench& b, const Summary& summary, const std::set<std::string>& wanted) {
  int absent = 0;
  for (const std::string& key : wanted) {
    if (summary.keys.count(key)) continue;
    if (++absent <= REPORTED) b.fail("stimulus: no edited frame of " + key);
  }
  if (absent > REPORTED) b.fail(std::to_string(absent) + " keys without an edited frame in all");
}

void report(Bench& b, const Summary& summary, int written, const std::string& extra = "") {
  std::printf("%s: %d frames checked, %d edited, %d inserted, %d unchanged, %d correctionFields written, "
              "%zu keys%s\n", b.test_name.c_str(), summary.checked, summary.edited, summary.inserted,
              summary.unchanged, written, summary.keys.size(), extra.c_str());
  if (summary.edited == 0) b.fail("no frame was edited");
}

std::string direction(const Seen& frame) { return frame.ingress ? "rx" : "tx"; }

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
// receive clocks at both ends of the offset range and near zero
void spread_clocks(Bench& b) {
  const double ppm[4] = {-100.0, 100.0, 20.0, -20.0};
  for (int port = 0; port < NUM_PORTS; ++port) b.set_rx_ppm(port, ppm[port % 4]);
}

void await_lock(Bench& b) {
  const uint32_t all = ((1u << NUM_PORTS) - 1) << 8;
  b.run_until([&] { return (b.read(REG_PORT_STATUS) & all) == all; }, 16000);
  if ((b.read(REG_PORT_STATUS) & all) != all) b.fail("followers not locked");
}

// Two phases give every layout each action: add, subtract, insert, QUEUE alone, pass, and the
// asymmetry alone.
const int PHASE_OPS[2][4] = {{ADD, SUB, INSERT, PASS}, {SUB, PASS, PASS, INSERT}};
const uint32_t PHASE_ASYM[2] = {0b0001, 0b1101};
const uint32_t PHASE_QUEUE[2] = {0b1000, 0b0001};
const int32_t PORT_ASYM[4] = {ASYM_MAX, ASYM_MIN, 1, -0x123456};
const uint32_t PORT_LATENCY[4] = {LATENCY_MAX, 0, 0x8000, 0x123456};

Settings phase_settings(int phase, int port) {
  const auto& ops = PHASE_OPS[phase];
  return per_type(PORT_LATENCY[(port + phase) % 4], PORT_ASYM[port % 4], {ops[0], ops[1], ops[2], ops[3]},
                  PHASE_ASYM[phase], PHASE_QUEUE[phase]);
}

// ----------------------------------------------------------------------------
// Every layout, action, lane and port
// ----------------------------------------------------------------------------
void test_layout(Bench& b, bool ingress) {
  steps::boot(b);
  spread_clocks(b);
  auto hints = drive_hints(b);
  for (int port = 0; port < NUM_PORTS; ++port) hints->mode[0][port] = hints->mode[1][port] = port % 2 ? 1 : 0;
  const auto layouts = load_frames("sweep_layouts");
  Ports ports;
  std::set<std::string> wanted;
  for (int phase = 0; phase < 2; ++phase) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      commit_both(b, ports, port, phase_settings(phase, port), phase_settings(1 - phase, port));
    }
    if (ingress && phase == 0) await_lock(b);
    for (int port = 0; port < NUM_PORTS; ++port) {
      int count = 0;
      for (const Frame& base : layouts) {
        for (int type = 0; type < 4; ++type) {
          for (int lane = 0; lane < 2; ++lane) {
            const uint64_t correction = 0x0000123456780000ull + static_cast<uint64_t>(count) * 0x10001;
            send_as(b, ports, ingress, port, retype(base, type, correction, -1, (count >> 1) & 1), lane);
            count++;
            const std::string action = label(ingress ? ports.rx[port] : ports.tx[port], type, ingress);
            if (writes_field(action) || (action.rfind("insert", 0) == 0)) {
              wanted.insert(std::to_string(port) + " " + base.name + " " + action.substr(0, action.find('+')) +
                            " lane" + std::to_string(4 * lane));
            }
          }
        }
        // general messages of the same layout pass untouched
        for (const int type : {8, 11}) send_as(b, ports, ingress, port, retype(base, type, ONES), (type + port) & 1);
      }
    }
    b.quiesce();
  }
  b.read_counters();

  b.final_checks.push_back([&b, wanted] {
    const int written = check_fields(b);
    const Summary summary = check_rules(b, [](const Seen& frame) {
      const std::string action = action_of(frame.name);
      return std::to_string(frame.port) + " " + stem_of(frame.name) + " " + action.substr(0, action.find('+')) +
             " lane" + (frame.lane4 ? "4" : "0");
    });
    report(b, summary, written);
    require_keys(b, summary, wanted);
  });
}

void test_layout_egress(Bench& b) { test_layout(b, false); }
void test_layout_ingress(Bench& b) { test_layout(b, true); }

// ----------------------------------------------------------------------------
// Frame ends in every lane after each field placement
// ----------------------------------------------------------------------------
std::string length_stem(const std::string& name) {
  const std::string stem = stem_of(name);
  return stem.substr(0, stem.rfind("_len"));
}

// lane of the terminate, which follows the last FCS byte
int end_lane(const Seen& frame) { return static_cast<int>((frame.in.size() + (frame.lane4 ? 4 : 0)) % 8); }

// Edge hints on every path, and on every port egress add, subtract, insert and pass with ASYM, and
// ingress subtract, add, insert and pass with ASYM. Returns once the followers lock.
Ports boot_edits(Bench& b, int rx_shift) {
  steps::boot(b);
  spread_clocks(b);
  auto hints = drive_hints(b);
  Ports ports;
  for (int port = 0; port < NUM_PORTS; ++port) {
    hints->mode[0][port] = hints->mode[1][port] = 1;
    commit_both(b, ports, port,
                per_type(PORT_LATENCY[port % 4], PORT_ASYM[port % 4], {ADD, SUB, INSERT, PASS}, 0b1001),
                per_type(PORT_LATENCY[(port + rx_shift) % 4], 0, {SUB, ADD, INSERT, PASS}, 0b1001));
  }
  await_lock(b);
  return ports;
}

void test_end_lanes(Bench& b) {
  const Ports ports = boot_edits(b, 1);
  const auto lengths = load_frames("sweep_lengths");
  const auto longest = load_frames("sweep_long");
  std::set<std::string> wanted;
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int ingress = 0; ingress < 2; ++ingress) {
      int count = 0;
      for (const Frame& base : lengths) {
        // the short lengths take every type and lane, the long ones one type and lane each
        const bool short_frame = base.bytes.size() < 1000;
        for (int type = 0; type < 4; ++type) {
          for (int lane = 0; lane < 2; ++lane) {
            if (!short_frame && (type != (count + port) % 4 || lane != ((count >> 2) & 1))) continue;
            send_as(b, ports, ingress != 0, port, retype(base, type, BIT63 - 0x10000 + count), lane);
          }
        }
        count++;
        if (short_frame) {
          const std::string stem = base.name.substr(0, base.name.rfind("_len"));
          for (int lane = 0; lane < 2; ++lane) {
            const int end = static_cast<int>((base.bytes.size() + 4 * lane) % 8);
            wanted.insert(std::string(ingress ? "rx" : "tx") + std::to_string(port) + " " + stem + " start" +
                          std::to_string(4 * lane) + " end" + std::to_string(end));
          }
        }
      }
      for (const Frame& base : longest) {
        send_as(b, ports, ingress != 0, port, retype(base, count % 2, ONES - count), (count + port) & 1);
        count++;
      }
    }
  }
  b.quiesce();
  b.read_counters();

  b.final_checks.push_back([&b, wanted] {
    const int written = check_fields(b);
    Summary summary = check_rules(b, [](const Seen& frame) {
      if (frame.in.size() >= 1000) return std::string("long ") + direction(frame);
      return direction(frame) + std::to_string(frame.port) + " " + length_stem(frame.name) + " start" +
             (frame.lane4 ? "4" : "0") + " end" + std::to_string(end_lane(frame));
    });
    report(b, summary, written, ", " + std::to_string(summary.keys["long tx"]) + "/" +
                                    std::to_string(summary.keys["long rx"]) + " long frames edited (egress/ingress)");
    require_keys(b, summary, wanted);
    if (summary.keys["long tx"] < 8 * NUM_PORTS || summary.keys["long rx"] < 8 * NUM_PORTS) {
      b.fail("stimulus: too few long frames edited");
    }
  });
}

// ----------------------------------------------------------------------------
// Latency, asymmetry, hint and correctionField limits
// ----------------------------------------------------------------------------
const uint64_t EDGE_FIELDS[] = {0, 1, 2, ONES, ONES - 1, ONES - 2, BIT63, BIT63 - 1, BIT63 + 1, 0x00007FFFFFFFFFFFull};
const int32_t EDGE_ASYMS[] = {ASYM_MIN, ASYM_MIN + 1, -1, 0, 1, ASYM_MAX - 1, ASYM_MAX};
const uint32_t EDGE_LATENCIES[] = {0, 1, LATENCY_MAX - 1, LATENCY_MAX};

Frame zero_checksum(const Frame& base) {
  Frame frame = base;
  write16(frame.bytes, frame_layout(frame.bytes).udp + 6, 0);
  frame.name += "_zero";
  refresh(frame.bytes);
  return frame;
}

template <typename T, size_t N>
int index_of(const T (&values)[N], T value) {
  for (size_t k = 0; k < N; ++k) {
    if (values[k] == value) return static_cast<int>(k);
  }
  return -1;
}

void test_time_limits(Bench& b) {
  steps::boot(b);
  spread_clocks(b);
  auto hints = drive_hints(b);
  for (int port = 0; port < NUM_PORTS; ++port) hints->mode[0][port] = hints->mode[1][port] = 1;
  const Frame udp4 = named("sweep_layouts", "udp4_ihl5");
  const std::vector<Frame> bases = {named("sweep_layouts", "l2"), udp4, zero_checksum(udp4),
                                    named("sweep_layouts", "vlan_sc_udp4_ihl15"),
                                    named("sweep_trailers", "udp6_t0_h0_d0_x2"),
                                    named("sweep_trailers", "udp6_sc_h64_d64_x7")};
  Ports ports;
  bool locked = false;
  for (int phase = 0; phase < 7; ++phase) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      const int32_t asym = EDGE_ASYMS[(phase + 3 * port) % 7];
      commit_both(b, ports, port,
                  per_type(EDGE_LATENCIES[(phase + port) % 4], asym, {ADD, SUB, INSERT, PASS}, 0b1111),
                  per_type(EDGE_LATENCIES[(phase + port + 2) % 4], asym, {SUB, ADD, PASS, ADD}, 0b0111));
    }
    if (!locked) await_lock(b);
    locked = true;
    // ingress first, while the follower counter is still below the largest hint
    for (int ingress = 1; ingress >= 0; --ingress) {
      for (int port = 0; port < NUM_PORTS; ++port) {
        int lane = port;
        for (const Frame& base : bases) {
          for (int type = 0; type < 4; ++type) {
            for (const uint64_t value : EDGE_FIELDS) send_as(b, ports, ingress != 0, port, retype(base, type, value), lane++ & 1);
          }
        }
      }
    }
    b.quiesce();
  }
  b.read_counters();

  b.final_checks.push_back([&b] {
    const int written = check_fields(b);
    const Summary summary = check_rules(b, [](const Seen& frame) { return direction(frame); });
    std::map<std::string, int> seen;
    for (const TimeRecord& record : b.time_records) {
      if (!record.written) continue;
      const std::string dir = record.ingress ? "rx" : "tx";
      const std::string op = record.op == ADD ? "add" : record.op == SUB ? "sub" : "pass";
      const int64_t asym = record.ingress ? record.asym : -record.asym;
      seen[dir + " " + op + " asym " + std::to_string(asym)]++;
      seen[dir + " field " + std::to_string(index_of(EDGE_FIELDS, record.field_in))]++;
      if (record.op == ADD || record.op == SUB) {
        seen[dir + " " + op + " hint " + std::to_string(hint_class(static_cast<uint32_t>(record.hint)))]++;
        seen[dir + " " + op + " latency " + std::to_string(index_of(EDGE_LATENCIES, static_cast<uint32_t>(record.latency)))]++;
        if (record.ingress && record.operand >= BIT63) seen["rx operand below zero"]++;
      }
    }
    int absent = 0;
    auto need = [&](const std::string& key) {
      if (!seen.count(key) && ++absent <= REPORTED) b.fail("stimulus: no correctionField written for " + key);
    };
    for (const std::string dir : {"tx", "rx"}) {
      for (const std::string op : {"add", "sub"}) {
        for (const int32_t asym : EDGE_ASYMS) need(dir + " " + op + " asym " + std::to_string(asym));
        for (int hint = 0; hint < 6; ++hint) need(dir + " " + op + " hint " + std::to_string(hint));
        for (int latency = 0; latency < 4; ++latency) need(dir + " " + op + " latency " + std::to_string(latency));
      }
      for (const int32_t asym : EDGE_ASYMS) {
        if (asym) need(dir + " pass asym " + std::to_string(asym));
      }
      for (int field = 0; field < 10; ++field) need(dir + " field " + std::to_string(field));
    }
    need("rx operand below zero");
    if (absent > REPORTED) b.fail(std::to_string(absent) + " limit cases without a written correctionField");
    report(b, summary, written, ", " + std::to_string(seen["rx operand below zero"]) + " ingress operands below zero");
  });
}

// ----------------------------------------------------------------------------
// Second and seconds wraps between the timestamp point and the field
// ----------------------------------------------------------------------------
void test_second_wrap(Bench& b) {
  steps::boot(b);
  auto hints = drive_hints(b);
  hints->span = 26u << 16;  // 26 ns, about one frame apart
  for (int port = 0; port < NUM_PORTS; ++port) hints->mode[0][port] = 2;
  const uint32_t latencies[4] = {0, LATENCY_MAX, 0x8000, 0x7FFF};  // 0.5 ns is the rounding edge
  Ports ports;
  for (int port = 0; port < NUM_PORTS; ++port) {
    commit_both(b, ports, port, per_type(latencies[port % 4], 0x3FF, {INSERT, INSERT, ADD, INSERT}, 0b0110),
                per_type(0, 0, {PASS, PASS, PASS, PASS}));
  }
  std::vector<Frame> bases;
  for (const char* name : {"l2_min", "udp4_ihl5_min", "vlan_sc_udp4_ihl15_min", "udp6_t0_h0_d0_min", "vlan_c_l2_min",
                           "udp6_sc_h64_d64_min", "udp4_ihl10_min"}) {
    bases.push_back(named("sweep_shortest", name));
  }

  // Each load puts the rollover 150 to 650 ns into a short burst, so that many samples fall next to it.
  const uint64_t seconds[] = {0, 1, 0xFFFFFFFFull, 0x100000000ull, 0xFFFFFFFFFFFEull, 0xFFFFFFFFFFFFull};
  int load = 0;
  for (int increment = 0; increment < 2; ++increment) {
    if (increment) {
      // 3 ns plus one fraction unit moves the rounding point of every later cycle
      b.write(REG_PHC_INCR_FRAC, 1);
      b.write(REG_PHC_INCR_NS, 3);
    }
    for (const uint64_t second : seconds) {
      for (int repeat = 0; repeat < 12; ++repeat) {
        steps::load_time(b, second, SECOND_NS - 150 - (37 * load) % 500);
        load++;
        for (int port = 0; port < NUM_PORTS; ++port) {
          for (int k = 0; k < 24; ++k) {
            const Frame& base = bases[(k + port) % bases.size()];
            send_as(b, ports, false, port, retype(base, k % 4, static_cast<uint64_t>(k) << 20), -1);
          }
        }
        b.quiesce();
      }
    }
  }
  b.read_counters();

  b.final_checks.push_back([&b] {
    const int written = check_fields(b);
    const Summary summary = check_rules(b, [](const Seen& frame) { return direction(frame); });
    int before = 0, after = 0, exact_end = 0, exact_start = 0, wrapped = 0, inserted = 0;
    Findings findings(b, REPORTED);
    int missing = 0;
    for (const Seen& frame : frames_seen(b, &missing)) {
      if (frame.ingress || action_of(frame.name).rfind("insert", 0) != 0) continue;
      const size_t ptp = frame.layout.ptp;
      const uint64_t second = get_bytes(frame.out, ptp + 34, 6);
      const uint32_t nanosecond = static_cast<uint32_t>(get_bytes(frame.out, ptp + 40, 4));
      inserted++;
      if (nanosecond >= SECOND_NS) findings.add("tx" + std::to_string(frame.port) + " '" + frame.name + "': inserted " +
                                                "nanoseconds " + std::to_string(nanosecond) + " not below 10^9");
      if (nanosecond >= SECOND_NS - 1000) before++;
      if (nanosecond < 1000) after++;
      if (nanosecond == SECOND_NS - 1) exact_end++;
      if (nanosecond == 0) exact_start++;
      if (second == 0 && nanosecond < 70000) wrapped++;
    }
    char text[200];
    std::snprintf(text, sizeof(text), ", %d inserted: %d in the last us of a second, %d in the first, %d at 999999999 ns, "
                  "%d at 0 ns, %d after the 48-bit wrap", inserted, before, after, exact_end, exact_start, wrapped);
    report(b, summary, written, text);
    if (before < 20 || after < 20 || exact_end < 3 || exact_start < 3 || wrapped < 4) {
      b.fail("stimulus: too few inserts next to the second rollover");
    }
  });
}

// ----------------------------------------------------------------------------
// UDP/IPv4 checksum and UDP/IPv6 trailer values
// ----------------------------------------------------------------------------
// Sets the pad word before the FCS so that the checksum updated for `correction` computes to zero,
// then makes the received checksum and the FCS good.
void tune_pad(std::vector<uint8_t>& bytes, uint64_t correction) {
  const FrameLayout layout = frame_layout(bytes);
  const size_t pad = bytes.size() - 6;
  std::vector<uint8_t> edited = bytes;
  write64(edited, layout.ptp + 8, correction);
  write16(edited, layout.udp + 6, 0);
  write16(edited, pad, 0);
  write16(bytes, pad, static_cast<uint16_t>(0xFFFF - udp_sum(edited, layout)));
  refresh(bytes);
}

// pad frame that takes the received checksum 0xFFFF, keeping correctionField
Frame checksum_ones(const Frame& base, int type, uint64_t correction) {
  Frame frame = retype(base, type, correction);
  tune_pad(frame.bytes, correction);
  frame.name = base.name + "_rx_ffff_type" + std::to_string(type);
  return frame;
}

// Pad frame whose updated checksum computes to zero. Pass with ASYM changes correctionField by the
// asymmetry alone, and an egress add by R + L + H, with R taken from the nominal increment.
void send_checksum_target(Bench& b, const Ports& ports, bool ingress, int port, const Frame& base, int type,
                          uint64_t correction) {
  Frame frame = retype(base, type, correction);
  frame.name = base.name + "_csum_target_type" + std::to_string(type);
  const Settings settings = ingress ? ports.rx[port] : ports.tx[port];
  const int64_t asym = settings.actions[type].asym ? (ingress ? settings.asym : -static_cast<int64_t>(settings.asym)) : 0;
  if (settings.actions[type].op == ADD && !ingress) {
    Send send;
    send.frame = frame;
    send.frame.name += "|" + label(settings, type, false);
    send.lane4 = port & 1;
    send.patch = [&b, settings, port, correction, asym](Send& self, uint64_t ahead) {
      const PathState& state = b.path(false, port);
      const uint64_t operand = nominal_residence(b.phc_cycle() + ahead + LATENCY) + (settings.latency & LATENCY_MAX) +
                               b.hint_of(state, state.cycle + ahead + LATENCY + 1, self.lane4 == 1);
      tune_pad(self.frame.bytes, correction + operand + static_cast<uint64_t>(asym));
    };
    b.send(false, port, send);
    return;
  }
  tune_pad(frame.bytes, correction + static_cast<uint64_t>(asym));
  send_as(b, ports, ingress, port, frame, port & 1);
}

const int TRAILER_VALUES[] = {0x0000, 0x0001, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF};

void test_checksums(Bench& b) {
  steps::boot(b);
  spread_clocks(b);
  auto hints = drive_hints(b);
  const uint32_t fixed[4] = {0, HINT_MAX, 0x12345, 0x80000000};
  for (int port = 0; port < NUM_PORTS; ++port) {
    hints->fixed[0][port] = fixed[port % 4];
    hints->fixed[1][port] = fixed[(port + 1) % 4];
  }
  Ports ports;
  const int32_t asyms[4] = {1, ASYM_MAX, ASYM_MIN, -1};
  for (int port = 0; port < NUM_PORTS; ++port) {
    commit_both(b, ports, port, per_type(0x1234, asyms[port % 4], {ADD, PASS, SUB, INSERT}, 0b0010),
                per_type(0x4321, asyms[port % 4], {PASS, ADD, SUB, INSERT}, 0b0001));
  }
  await_lock(b);

  const auto pads = load_frames("sweep_checksum_pads");
  const auto trailers = load_frames("sweep_trailers");
  const uint64_t fields[] = {ONES, 0, BIT63, 0x0123456789ABCDEFull};
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int ingress = 0; ingress < 2; ++ingress) {
      int lane = port;
      for (const Frame& pad : pads) {
        for (int type = 0; type < 4; ++type) {
          send_as(b, ports, ingress != 0, port, zero_checksum(retype(pad, type, 0x4000 + type)), lane++ & 1);
          send_as(b, ports, ingress != 0, port, checksum_ones(pad, type, BIT63 + type), lane++ & 1);
        }
        send_checksum_target(b, ports, ingress != 0, port, pad, ingress ? 0 : 1, 0x1000 * (port + 1));
        if (!ingress) send_checksum_target(b, ports, false, port, pad, 0, 0x2000 * (port + 1));
      }
      for (const Frame& base : trailers) {
        for (const int value : TRAILER_VALUES) {
          for (int type = 0; type < 4; ++type) {
            // type 1 on egress and type 0 on ingress pass with ASYM, so ones and zero meet the asymmetry of +-1
            send_as(b, ports, ingress != 0, port, retype(base, type, fields[(type + value + ingress) % 4], value),
                    lane++ & 1);
          }
        }
      }
    }
  }
  b.quiesce();
  b.read_counters();

  b.final_checks.push_back([&b] {
    const int written = check_fields(b);
    const Summary summary = check_rules(b, [](const Seen& frame) {
      const bool v6 = is_udp6(frame.layout);
      const size_t at = v6 ? static_cast<size_t>(frame.layout.trailer) : frame.layout.udp + 6;
      char text[80];
      std::snprintf(text, sizeof(text), "%s %s in %04x out %04x", direction(frame).c_str(), v6 ? "trailer" : "checksum",
                    read16(frame.in, at), read16(frame.out, at));
      return std::string(text);
    });
    std::map<std::string, int> classes;
    Findings findings(b, REPORTED);
    for (const auto& entry : summary.keys) {
      const std::string& key = entry.first;
      const std::string dir = key.substr(0, 2);
      if (key.find("checksum in 0000") != std::string::npos) {
        classes[dir + " checksum zero kept"] += entry.second;
        if (key.find("out 0000") == std::string::npos) findings.add(key + ": a zero UDP/IPv4 checksum was changed");
      } else if (key.find("checksum in ffff") != std::string::npos) {
        classes[dir + " checksum ffff in"] += entry.second;
      } else if (key.find("checksum") != std::string::npos && key.find("out ffff") != std::string::npos) {
        classes[dir + " checksum ffff out"] += entry.second;
      }
      if (key.find("trailer") != std::string::npos) {
        classes[dir + " trailer in " + key.substr(key.find(" in ") + 4, 4)] += entry.second;
        if (key.find("out 0000") != std::string::npos) classes[dir + " trailer out 0000"] += entry.second;
        if (key.find("out ffff") != std::string::npos) classes[dir + " trailer out ffff"] += entry.second;
      }
    }
    int missing = 0;
    for (const Seen& frame : frames_seen(b, &missing)) {
      if (frame.name.find("csum_target") == std::string::npos) continue;
      const uint16_t value = read16(frame.out, frame.layout.udp + 6);
      if (value != 0xFFFF) findings.add(std::string(frame.ingress ? "rx" : "tx") + std::to_string(frame.port) + " '" +
                                        frame.name + "': updated checksum computes to zero but left as " +
                                        steps::hex(value));
    }
    std::string text;
    for (const std::string dir : {"tx", "rx"}) {
      std::vector<std::string> needed = {dir + " checksum zero kept", dir + " checksum ffff in", dir + " checksum ffff out",
                                         dir + " trailer out 0000", dir + " trailer out ffff"};
      for (const int value : TRAILER_VALUES) {
        char key[40];
        std::snprintf(key, sizeof(key), "%s trailer in %04x", dir.c_str(), value);
        needed.push_back(key);
      }
      for (const std::string& key : needed) {
        text += ", " + key + " " + std::to_string(classes[key]);
        if (classes[key] == 0) b.fail("stimulus: no edited frame with " + key);
      }
    }
    report(b, summary, written, text);
  });
}

// ----------------------------------------------------------------------------
// Shortest frames of every layout at line rate
// ----------------------------------------------------------------------------
void test_line_rate(Bench& b) {
  const Ports ports = boot_edits(b, 2);
  auto frames = load_frames("sweep_shortest");
  for (int round = 0; round < 4; ++round) {
    TrafficPlan plan;
    plan.lane = round < 2 ? Lane::RANDOM : round == 2 ? Lane::ZERO : Lane::FOUR;
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (int ingress = 0; ingress < 2; ++ingress) {
        b.path(ingress != 0, port).plan = plan;
        std::shuffle(frames.begin(), frames.end(), b.rng);
        int count = port;
        for (const Frame& base : frames) {
          send_as(b, ports, ingress != 0, port, retype(base, count % 4, ONES - count), -1);
          count++;
        }
      }
    }
    b.quiesce();
  }
  b.read_counters();

  b.final_checks.push_back([&b] {
    const int written = check_fields(b);
    const Summary summary = check_rules(b, [](const Seen& frame) { return direction(frame); });
    // starts at the earliest position the MAC and PCS models allow: 8 bytes after the terminate
    // and 80 bytes after the previous start, rounded up to the frame's start lane
    int pairs = 0, close = 0;
    for (int index = 0; index < NUM_PATHS; ++index) {
      const PathState& state = b.path(index >= NUM_PORTS, index % NUM_PORTS);
      for (const Segment& segment : state.segments) {
        const auto frames = split_frames(segment.in);
        for (size_t k = 1; k < frames.size(); ++k) {
          const FrameView& last = frames[k - 1];
          const int64_t last_start = 8 * static_cast<int64_t>(last.start_index) + (last.lane4 ? 4 : 0);
          const int64_t terminate = last_start + 8 + static_cast<int64_t>(last.bytes.size());
          const int64_t start = 8 * static_cast<int64_t>(frames[k].start_index) + (frames[k].lane4 ? 4 : 0);
          pairs++;
          if (start <= std::max(terminate + 8, last_start + 80) + 8) close++;
        }
      }
    }
    report(b, summary, written, ", " + std::to_string(close) + " of " + std::to_string(pairs) + " starts back to back");
    if (pairs == 0 || close * 100 < pairs * 95) b.fail("stimulus: fewer than 95% of the frames back to back");
  });
}

}  // namespace

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
namespace {
const RegisterTest tests[] = {
    {"sweep_layout_egress", test_layout_egress, 21},
    {"sweep_layout_ingress", test_layout_ingress, 22},
    {"sweep_end_lanes", test_end_lanes, 23},
    {"sweep_time_limits", test_time_limits, 24},
    {"sweep_second_wrap", test_second_wrap, 25},
    {"sweep_checksums", test_checksums, 26},
    {"sweep_line_rate", test_line_rate, 27},
};
}  // namespace
