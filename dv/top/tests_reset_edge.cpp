// ============================================================================
// tests_reset_edge.cpp: resets at a frame's end and during a commit
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_bytes.h"
#include "placement.h"

using namespace bench;

namespace {

constexpr int KIND_NONE = -1, KIND_EDITED = 0, KIND_ERRORED = 2;
const char* const COUNTER_NAMES[3] = {"CNT_EDITED", "CNT_SKIPPED", "CNT_ERRORED"};
const char* const KIND_NAMES[3] = {"edited", "skipped", "errored"};

constexpr int RX_RESET_CYCLES = 8;
constexpr int CORE_RESET_CYCLES = 6;
constexpr uint32_t ALL_PORTS = (1u << NUM_PORTS) - 1;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08x", value);
  return text;
}

// ----------------------------------------------------------------------------
// Settings and frames
// ----------------------------------------------------------------------------
// Types 0, 2 and 3 are edited by the asymmetry alone and type 1 is an ingress insert, which reads as
// pass and is counted as skipped. No action needs the ingress time, so no test waits for lock.
Settings rx_a() { return per_type(0x2400, 0x1357, {PASS, INSERT, PASS, PASS}, 0b1101); }
Settings rx_b() { return per_type(0x5100, -0x2468, {PASS, INSERT, PASS, PASS}, 0b1101); }

// the shadow holds one asymmetry for both directions
Settings tx_of(const Settings& rx) { return make_settings(0, rx.asym, PASS); }

void commit_all(Bench& b, const Settings& rx) {
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx_of(rx), rx);
}

agr_model::Sample valid_sample(const Settings& settings) {
  agr_model::Sample point;
  point.settings = settings;
  point.settings_valid = true;
  return point;
}

// counter kind of the frame when it leaves whole with valid settings, from the model
int whole_kind(const Frame& frame, bool lane4, const Settings& settings) {
  std::vector<Word> words = agr_model::frame_to_words(frame.bytes, lane4);
  words.resize(words.size() + 2 * LATENCY, Word{});
  const auto detail = agr_model::run_path_detail(
      true, words, [&](size_t) { return valid_sample(settings); }, MAX_VLAN);
  if (detail.frames.size() != 1) return KIND_NONE;
  return detail.frames[0].count - 1;
}

// event frames of every layout, sorted by the counter the model gives them
struct Pools {
  std::vector<Frame> kind[3];
};

Pools frame_pools(const Settings& settings) {
  Pools pools;
  for (const char* set : {"l2_events", "udp4_events", "udp6_events", "vlan_events", "runts"}) {
    for (const Frame& frame : load_frames(set)) {
      const int kind = whole_kind(frame, false, settings);
      if (kind >= 0 && kind == whole_kind(frame, true, settings)) pools.kind[kind].push_back(frame);
    }
  }
  return pools;
}

void read_all(Bench& b, uint32_t (&values)[NUM_PORTS][3]) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int kind = 0; kind < 3; ++kind) values[port][kind] = b.read(counter_reg(port, kind));
  }
}

// start word of a sent frame in the recorded input
const Segment* find_start(const PathState& path, size_t send_id, size_t* index) {
  for (const Segment& segment : path.segments) {
    for (const StartInfo& start : segment.starts) {
      if (start.send_id != send_id) continue;
      *index = start.index;
      return &segment;
    }
  }
  return nullptr;
}

bool same(const Word& a, const Word& b) { return a.data == b.data && a.ctrl == b.ctrl; }

// ----------------------------------------------------------------------------
// Receive reset at a frame's last word
// ----------------------------------------------------------------------------
// The offset of a trial is the receive cycle that the first reset edge ends, minus the cycle in which
// the terminate's word is on o_rx_mac. A frame whose terminate has left is counted exactly once, one
// whose terminate entered but has not left may or may not be, and one whose terminate had not entered
// is cut and never counted.
struct TermTrial {
  int port = 0;
  int offset = 0;
  int kind = KIND_EDITED;
  bool lane4 = false;
  size_t send_id = 0;
  uint32_t before[NUM_PORTS][3] = {};
  uint32_t after[NUM_PORTS][3] = {};
  uint32_t first = 0;  // the frame's counter, read in the first core cycle after the reset
  bool first_err = false;
  uint32_t dropped = 0;
  uint32_t status = 0;
};

void run_term_trial(Bench& b, TermTrial& trial, const Frame& frame, const Settings& rx) {
  const int port = trial.port;
  const std::string what = "receive reset trial, port " + std::to_string(port);
  PathState& path = b.path(true, port);
  b.quiesce(40);
  b.expect_write(REG_RX_DROPPED, ALL_PORTS, true, what + ": RX_DROPPED clear");
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, what + ": IRQ_STATUS clear");
  read_all(b, trial.before);

  const uint64_t start = path.cycle + 4;
  trial.send_id = place_frame(b, port, frame, start, trial.lane4);
  const uint64_t terminate = start + 1 + (frame.bytes.size() + (trial.lane4 ? 4 : 0)) / 8;
  const uint64_t edge = terminate + LATENCY + trial.offset;
  b.run_until([&] { return path.cycle + 1 >= edge; }, 400);
  b.rx_reset(port, RX_RESET_CYCLES);
  b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);

  trial.first = b.read(counter_reg(port, trial.kind), &trial.first_err);
  b.quiesce(80);
  trial.dropped = b.read(REG_RX_DROPPED);
  trial.status = b.read(REG_PORT_STATUS);
  read_all(b, trial.after);
  b.commit(port, tx_of(rx), rx);
}

void check_term_trial(Bench& b, const TermTrial& trial, const Settings& rx) {
  const int port = trial.port;
  const PathState& path = b.path(true, port);
  const Send& sent = path.sends[trial.send_id];
  char label[200];
  std::snprintf(label, sizeof(label), "port %d, %s frame '%s' of %zu bytes, start lane %d, first reset edge %+d "
                "cycles from its terminate's word on o_rx_mac", port, KIND_NAMES[trial.kind],
                sent.frame.name.c_str(), sent.frame.bytes.size(), trial.lane4 ? 4 : 0, trial.offset);
  const std::string what = label;

  // placement against the recorded edges
  size_t index = 0;
  const Segment* segment = find_start(path, trial.send_id, &index);
  if (!segment) {
    b.fail(what + ": start not found at the input (testbench placement)");
    return;
  }
  const size_t terminate = index + 1 + (sent.frame.bytes.size() + (trial.lane4 ? 4 : 0)) / 8;
  const size_t edge = segment->in.size();
  const long seen = static_cast<long>(edge) - static_cast<long>(terminate + LATENCY);
  if (!segment->cut || seen != trial.offset) {
    b.fail(what + ": the reset edge fell " + std::to_string(seen) + " cycles from the terminate's output "
           "cycle (testbench placement)");
    return;
  }
  const int kind = whole_kind(sent.frame, trial.lane4, rx);
  if (kind != trial.kind) {
    b.fail(what + ": the model counts the frame as " + (kind < 0 ? "nothing" : KIND_NAMES[kind]) +
           " (testbench frame choice)");
    return;
  }

  // whether the terminate's word left, and what the model says it must be
  const auto result = agr_model::run_path_detail(
      true, segment->in, [&](size_t start) { return b.frame_sample(path, *segment, start); }, MAX_VLAN).result;
  const bool entered = terminate < edge;
  bool left = terminate + LATENCY < edge;
  std::string last_word = "before the reset";
  if (terminate + LATENCY == edge) {
    left = segment->has_reset_out && terminate < result.out.size() && same(segment->reset_out, result.out[terminate]);
    last_word = segment->has_reset_out ? hex_word(segment->reset_out) : "not recorded";
    if (!left && terminate < result.out.size()) last_word += ", model " + hex_word(result.out[terminate]);
  }
  const uint32_t lowest = left ? 1 : 0;
  const uint32_t highest = entered ? 1 : 0;

  uint32_t rise[NUM_PORTS][3];
  for (int other = 0; other < NUM_PORTS; ++other) {
    for (int counter = 0; counter < 3; ++counter) {
      rise[other][counter] = trial.after[other][counter] - trial.before[other][counter];
    }
  }
  std::printf("%s: terminate %s, left whole %d (word in the first reset cycle %s); %s +%u %s +%u %s +%u\n",
              what.c_str(), entered ? "entered" : "not entered", left ? 1 : 0, last_word.c_str(),
              COUNTER_NAMES[0], rise[port][0], COUNTER_NAMES[1], rise[port][1], COUNTER_NAMES[2], rise[port][2]);

  // counts of every port and kind
  for (int other = 0; other < NUM_PORTS; ++other) {
    for (int counter = 0; counter < 3; ++counter) {
      const bool own = other == port && counter == kind;
      const uint32_t low = own ? lowest : 0, high = own ? highest : 0;
      if (rise[other][counter] >= low && rise[other][counter] <= high) continue;
      char text[400];
      std::snprintf(text, sizeof(text), "%s: %s(%d) rose by %u over the reset, expected %s", what.c_str(),
                    COUNTER_NAMES[counter], other, rise[other][counter],
                    !own ? "0"
                    : left ? "1, because the frame left whole"
                    : entered ? "0 or 1, because the reset came while the terminate was in the line"
                              : "0, because the reset cut the frame before its terminate entered");
      b.fail(text);
    }
  }

  // the access in the first core cycle after the reset
  const uint32_t early = trial.first - trial.before[port][kind];
  if (trial.first_err || early > highest) {
    b.fail(what + ": " + COUNTER_NAMES[kind] + " read in the first core cycle after the reset returned " +
           hex(trial.first) + " PSLVERR " + std::to_string(trial.first_err) + ", expected at most " +
           std::to_string(highest) + " above " + hex(trial.before[port][kind]) + " without PSLVERR");
  }

  // settings of the reset port dropped, the others kept
  if (trial.dropped != (1u << port)) {
    b.fail(what + ": RX_DROPPED " + hex(trial.dropped) + " after the reset, expected only bit " +
           std::to_string(port));
  }
  const uint32_t valid = (trial.status >> 16) & 0xFF;
  const uint32_t ready = trial.status & 0xFF;
  if (valid != (ALL_PORTS & ~(1u << port)) || ready != ALL_PORTS) {
    b.fail(what + ": PORT_STATUS " + hex(trial.status) + " after the reset, expected RX_READY of every port "
           "and RX_VALID of every port but " + std::to_string(port));
  }
}

void run_term_trials(Bench& b, std::vector<TermTrial> plan, const std::vector<const Frame*>& frames) {
  const Settings rx = rx_a();
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
  commit_all(b, rx);
  auto trials = std::make_shared<std::vector<TermTrial>>(std::move(plan));
  for (size_t k = 0; k < trials->size(); ++k) run_term_trial(b, (*trials)[k], *frames[k], rx);
  b.final_checks.push_back([&b, trials, rx] {
    for (const TermTrial& trial : *trials) check_term_trial(b, trial, rx);
  });
}

// an edited L2 Sync whose terminate's word leaves in the cycle that the first reset edge ends
void test_rx_reset_term(Bench& b) {
  const Settings rx = rx_a();
  const auto frames = load_frames("l2_events");
  const Frame* sync = nullptr;
  for (const Frame& frame : frames) {
    if (!sync && whole_kind(frame, false, rx) == KIND_EDITED && (frame.bytes[14] & 0xF) == 0) sync = &frame;
  }
  if (!sync) {
    b.fail("no edited L2 Sync in the frame set (testbench frames)");
    return;
  }
  TermTrial trial;
  trial.port = 0;
  trial.offset = 0;
  trial.kind = KIND_EDITED;
  run_term_trials(b, {trial}, {sync});
}

// first reset edge from eight cycles before to three after, every counter and both start lanes
constexpr int SWEEP_EARLY = -8, SWEEP_LATE = 3;

void test_rx_reset_sweep(Bench& b, int port) {
  const Settings rx = rx_a();
  const Pools pools = frame_pools(rx);
  for (int kind = 0; kind < 3; ++kind) {
    if (pools.kind[kind].empty()) {
      b.fail(std::string("no ") + KIND_NAMES[kind] + " frame in the frame sets (testbench frames)");
      return;
    }
  }
  std::vector<TermTrial> plan;
  std::vector<const Frame*> frames;
  size_t number = 0;
  for (int offset = SWEEP_EARLY; offset <= SWEEP_LATE; ++offset) {
    for (int kind = 0; kind < 3; ++kind) {
      for (int lane = 0; lane < 2; ++lane) {
        TermTrial trial;
        trial.port = port;
        trial.offset = offset;
        trial.kind = kind;
        trial.lane4 = lane != 0;
        plan.push_back(trial);
        const std::vector<Frame>& pool = pools.kind[kind];
        frames.push_back(&pool[(7 * number++) % pool.size()]);
      }
    }
  }
  run_term_trials(b, plan, frames);
}

// ----------------------------------------------------------------------------
// Core reset during a commit
// ----------------------------------------------------------------------------
// A trial writes GO to one port, whose ingress part is then copied in the receive domain, and asserts
// the core reset so that it is first sampled low a given number of core edges after the edge E that
// ends the GO access. Ingress frames after the reset must see invalid settings until a new commit.
struct CommitTrial {
  int port = 0;
  int offset = 3;
  uint64_t lead_fs = 0;       // receive edge ahead of the core edge, 0 to leave the phase
  uint64_t go_edge = 0;       // core edge E
  uint64_t reset_edge = 0;    // first core edge that sampled the reset low
  uint32_t first_status = 0;  // PORT_STATUS in the first cycle after the reset
  bool first_err = false;
  uint32_t busy = 0, dropped = 0;
  uint32_t invalid_status = 0;
  uint32_t invalid_counts[NUM_PORTS][3] = {};
  uint32_t edited_counts[3] = {};
  std::vector<size_t> invalid_ids, edited_ids;
  int edited_expected[3] = {0, 0, 0};
};

constexpr int FRAMES_INVALID = 4;
constexpr int FRAMES_EDITED = 3;

// A receive clock's rising edge is placed lead_fs ahead of the core clock's. The bench evaluates edges of
// equal time one after the other, so clocks count as aligned with a lead of 1 ps, at which the receive
// flops take the core values of before the shared edge, as they do at equal edges.
constexpr uint64_t ALIGN_LEAD_FS = 1000;

void set_lead(Bench& b, int port, uint64_t lead_fs) {
  const PathState& path = b.path(true, port);
  const uint64_t cycle = path.cycle;
  b.run_until([&] { return path.cycle != cycle; }, 10);
  const uint64_t phase = b.now_fs() % CORE_PERIOD_FS;
  const uint64_t stop = (3 * CORE_PERIOD_FS - phase - lead_fs) % CORE_PERIOD_FS;
  if (stop != 0) b.stop_rx(port, stop);
}

struct Outcome {
  bool found = false;       // whole at the output
  bool error_char = false;  // error character in place of the last FCS byte
  bool changed = false;     // any other byte differs from the input
  std::string model;        // settings under which the model gives the same output words
};

Outcome frame_outcome(Bench& b, int port, size_t send_id, const Settings& settings) {
  Outcome outcome;
  const PathState& path = b.path(true, port);
  size_t index = 0;
  const Segment* segment = find_start(path, send_id, &index);
  if (!segment) return outcome;
  const size_t end = std::min(segment->in.size(), index + 2048 / 8 + 4);
  if (index + LATENCY >= segment->out.size()) return outcome;
  const size_t out_end = std::min(segment->out.size(), end + LATENCY);
  const std::vector<Word> in(segment->in.begin() + index, segment->in.begin() + end);
  const std::vector<Word> out(segment->out.begin() + index + LATENCY, segment->out.begin() + out_end);
  const frame_bytes::Passage passage = frame_bytes::compare_first(in, out, false);
  if (!passage.found) return outcome;
  outcome.found = true;
  outcome.error_char = passage.error_char;
  outcome.changed = passage.changed;

  // the frame's own words through the model, once with invalid and once with the given settings
  const size_t length = std::min({passage.length / 8 + 4, in.size(), out.size()});
  const std::vector<Word> words(in.begin(), in.begin() + length);
  for (int choice = 0; choice < 2; ++choice) {
    auto sampler = [&](size_t) {
      agr_model::Sample point = b.frame_sample(path, *segment, index);
      point.settings_valid = choice == 1;
      if (choice == 1) point.settings = settings;
      return point;
    };
    const auto result = agr_model::run_path_detail(true, words, sampler, MAX_VLAN).result;
    bool equal = result.out.size() == length;
    for (size_t k = 0; k < length && equal; ++k) equal = same(result.out[k], out[k]);
    if (equal) outcome.model += std::string(outcome.model.empty() ? "" : " or ") +
                                (choice == 0 ? "invalid settings" : "the committed settings");
  }
  if (outcome.model.empty()) outcome.model = "no settings";
  return outcome;
}

std::string describe(const Outcome& outcome) {
  if (!outcome.found) return "not found whole at the output";
  if (outcome.error_char) return outcome.changed ? "edited and given the error character" : "error character, no edit";
  return outcome.changed ? "edited, no error character" : "passed unedited, no error character";
}

void run_commit_trial(Bench& b, CommitTrial& trial, const Pools& pools, size_t number) {
  const int port = trial.port;
  const Settings settings_a = rx_a(), settings_b = rx_b();
  const std::string what = "core reset trial " + std::to_string(number) + ", port " + std::to_string(port);
  PathState& path = b.path(true, port);
  b.quiesce(40);
  if (trial.lead_fs != 0) set_lead(b, port, trial.lead_fs);

  // reset request at the pre-edge step of edge E + offset - 1, and the first edge that samples it low
  uint64_t arm_edge = 0;
  trial.reset_edge = 0;
  b.core_monitors.push_back([&b, &trial, &arm_edge] {
    const uint64_t edge = b.core_cycle() + 1;
    if (arm_edge != 0 && edge == arm_edge) b.core_reset(CORE_RESET_CYCLES);
    if (arm_edge != 0 && edge > arm_edge && trial.reset_edge == 0 && b.core_in_reset()) trial.reset_edge = edge;
  });

  // GO with settings B; the access phase ends at edge E, three edges after the request
  b.write_shadow(port, tx_of(settings_b), settings_b);
  std::printf("%s: receive edge %.3f ns ahead of the core edge, GO, core reset first sampled low %d edges "
              "after it\n", what.c_str(), static_cast<double>(trial.lead_fs) * 1e-6, trial.offset);
  std::fflush(stdout);
  trial.go_edge = b.core_cycle() + 3;
  arm_edge = trial.go_edge + trial.offset - 1;
  b.expect_write(REG_SET_COMMIT, 1, true, what + ": GO");
  const uint64_t go_ps = b.now();
  b.settings_change(false, port, go_ps, true, tx_of(settings_b));
  Settings full_b = settings_b;
  full_b.asym = tx_of(settings_b).asym;
  b.settings_change(true, port, go_ps, true, full_b);
  if (b.core_cycle() != trial.go_edge) {
    b.fail(what + ": the GO access ended at core edge " + std::to_string(b.core_cycle()) + ", expected " +
           std::to_string(trial.go_edge) + " (testbench timing)");
  }

  // the access in the first cycle after the reset
  b.run_until([&] { return b.core_in_reset(); }, 20);
  b.run_until([&] { return b.core_reset_left() == 0; }, 20);
  trial.first_status = b.read(REG_PORT_STATUS, &trial.first_err);
  b.core_monitors.pop_back();
  arm_edge = 0;
  const uint64_t reset_ps = b.now();
  trial.busy = b.read(REG_SET_COMMIT);
  trial.dropped = b.read(REG_RX_DROPPED);
  b.run_core(40);

  // frames of every kind while the settings are invalid
  for (int k = 0; k < FRAMES_INVALID; ++k) {
    const std::vector<Frame>& pool = pools.kind[k % 3];
    Send send{pool[(5 * number + k) % pool.size()]};
    send.lane4 = (k + static_cast<int>(number)) & 1;
    b.send(true, port, send);
    trial.invalid_ids.push_back(path.sends.size() + path.queue.size() - 1);
  }
  b.quiesce(80);
  trial.invalid_status = b.read(REG_PORT_STATUS);
  read_all(b, trial.invalid_counts);
  b.mark_fuzzy(go_ps > 100000 ? go_ps - 100000 : 0, reset_ps + 100000);
  b.read_counters();

  // settings A again on every port, and frames edited with them
  commit_all(b, settings_a);
  uint32_t before[NUM_PORTS][3];
  read_all(b, before);
  for (int k = 0; k < FRAMES_EDITED; ++k) {
    const std::vector<Frame>& pool = pools.kind[KIND_EDITED];
    Send send{pool[(3 * number + 2 * k + 1) % pool.size()]};
    send.lane4 = (k + static_cast<int>(number) + 1) & 1;
    trial.edited_expected[whole_kind(send.frame, send.lane4 != 0, settings_a)]++;
    b.send(true, port, send);
    trial.edited_ids.push_back(path.sends.size() + path.queue.size() - 1);
  }
  b.quiesce(80);
  uint32_t after[NUM_PORTS][3];
  read_all(b, after);
  for (int kind = 0; kind < 3; ++kind) trial.edited_counts[kind] = after[port][kind] - before[port][kind];
  b.read_counters();
}

void check_commit_trial(Bench& b, const CommitTrial& trial, size_t number) {
  const int port = trial.port;
  char label[160];
  std::snprintf(label, sizeof(label), "core reset trial %zu, port %d, receive edge %.3f ns ahead, reset first "
                "sampled low at E+%d", number, port, static_cast<double>(trial.lead_fs) * 1e-6, trial.offset);
  const std::string what = label;
  const Settings settings_a = rx_a();

  if (trial.reset_edge != trial.go_edge + trial.offset) {
    b.fail(what + ": the reset was first sampled low at core edge " + std::to_string(trial.reset_edge) +
           ", E is " + std::to_string(trial.go_edge) + " (testbench timing)");
    return;
  }

  // registers after the reset
  if (trial.first_err || ((trial.first_status >> 16) & 0xFF) != 0) {
    b.fail(what + ": PORT_STATUS read in the first cycle after the reset returned " + hex(trial.first_status) +
           " PSLVERR " + std::to_string(trial.first_err) + ", expected RX_VALID clear for every port");
  }
  if ((trial.busy & 1) || trial.dropped != 0) {
    b.fail(what + ": SET_COMMIT " + hex(trial.busy) + " and RX_DROPPED " + hex(trial.dropped) +
           " after the reset, expected both zero because the reset clears them and no commit runs");
  }
  if (((trial.invalid_status >> 16) & 0xFF) != 0) {
    b.fail(what + ": PORT_STATUS " + hex(trial.invalid_status) + " before the new commit, expected RX_VALID "
           "clear for every port");
  }

  // frames while the settings are invalid
  for (size_t id : trial.invalid_ids) {
    const Outcome outcome = frame_outcome(b, port, id, settings_a);
    std::printf("%s: frame '%s' before the new commit: %s (the model with %s gives it)\n", what.c_str(),
                b.path(true, port).sends[id].frame.name.c_str(), describe(outcome).c_str(), outcome.model.c_str());
    if (!outcome.found || !outcome.error_char || outcome.changed || outcome.model.find("invalid") == std::string::npos) {
      b.fail(what + ": frame '" + b.path(true, port).sends[id].frame.name + "' after the reset " +
             describe(outcome) + " (the model with " + outcome.model + " gives it), expected the error "
             "character without an edit, because the ingress settings are invalid");
    }
  }
  for (int other = 0; other < NUM_PORTS; ++other) {
    for (int kind = 0; kind < 3; ++kind) {
      const uint32_t expected = other == port && kind == KIND_ERRORED ? FRAMES_INVALID : 0;
      if (trial.invalid_counts[other][kind] == expected) continue;
      b.fail(what + ": " + COUNTER_NAMES[kind] + "(" + std::to_string(other) + ") reads " +
             std::to_string(trial.invalid_counts[other][kind]) + " after the reset and the frames before the new "
             "commit, expected " + std::to_string(expected));
    }
  }

  // frames after the new commit
  for (size_t id : trial.edited_ids) {
    const Outcome outcome = frame_outcome(b, port, id, settings_a);
    std::printf("%s: frame '%s' after the new commit: %s (the model with %s gives it)\n", what.c_str(),
                b.path(true, port).sends[id].frame.name.c_str(), describe(outcome).c_str(), outcome.model.c_str());
    if (!outcome.found || outcome.error_char || !outcome.changed || outcome.model != "the committed settings") {
      b.fail(what + ": frame '" + b.path(true, port).sends[id].frame.name + "' after the new commit " +
             describe(outcome) + " (the model with " + outcome.model + " gives it), expected an edit with the "
             "committed settings");
    }
  }
  for (int kind = 0; kind < 3; ++kind) {
    if (trial.edited_counts[kind] == static_cast<uint32_t>(trial.edited_expected[kind])) continue;
    b.fail(what + ": " + COUNTER_NAMES[kind] + "(" + std::to_string(port) + ") rose by " +
           std::to_string(trial.edited_counts[kind]) + " over the frames after the new commit, expected " +
           std::to_string(trial.edited_expected[kind]));
  }
}

void run_commit_trials(Bench& b, std::vector<CommitTrial> plan, bool skewed) {
  if (skewed) {
    const double ppm[] = {60, -85, 25, -40, 95, -15, 70, -55};
    for (int port = 0; port < NUM_PORTS; ++port) b.set_rx_ppm(port, ppm[port % 8]);
  }
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
  const Pools pools = frame_pools(rx_a());
  for (int kind = 0; kind < 3; ++kind) {
    if (pools.kind[kind].empty()) {
      b.fail(std::string("no ") + KIND_NAMES[kind] + " frame in the frame sets (testbench frames)");
      return;
    }
  }
  commit_all(b, rx_a());
  auto trials = std::make_shared<std::vector<CommitTrial>>(std::move(plan));
  for (size_t k = 0; k < trials->size(); ++k) run_commit_trial(b, (*trials)[k], pools, k);
  b.final_checks.push_back([&b, trials] {
    for (size_t k = 0; k < trials->size(); ++k) check_commit_trial(b, (*trials)[k], k);
  });
}

// clocks aligned, GO to port 0, the reset first sampled low at E+3 and held six cycles
void test_core_reset_commit(Bench& b) {
  CommitTrial trial;
  trial.port = 0;
  trial.offset = 3;
  trial.lead_fs = ALIGN_LEAD_FS;
  run_commit_trials(b, {trial}, false);
}

// E+1 to E+8; an access cannot end at an edge that samples the reset low, so E itself is not a case
constexpr int COMMIT_FIRST = 1, COMMIT_LAST = 8;

// aligned clocks, or receive clocks off by up to 95 ppm at four phases against the core clock
void test_core_reset_sweep(Bench& b, bool skewed) {
  const uint64_t aligned[] = {ALIGN_LEAD_FS};
  const uint64_t phases[] = {320000, 960000, 1600000, 2240000};
  std::vector<CommitTrial> plan;
  for (int offset = COMMIT_FIRST; offset <= COMMIT_LAST; ++offset) {
    for (uint64_t lead : skewed ? std::vector<uint64_t>(std::begin(phases), std::end(phases))
                                : std::vector<uint64_t>(std::begin(aligned), std::end(aligned))) {
      CommitTrial trial;
      trial.port = static_cast<int>(plan.size()) % NUM_PORTS;
      trial.offset = offset;
      trial.lead_fs = lead;
      plan.push_back(trial);
    }
  }
  run_commit_trials(b, plan, skewed);
}

const RegisterTest registered[] = {
    {"rx_reset_term", test_rx_reset_term},
    {"rx_reset_sweep0", [](Bench& b) { test_rx_reset_sweep(b, 0); }},
    {"rx_reset_sweep2", [](Bench& b) { test_rx_reset_sweep(b, 2 % NUM_PORTS); }},
    {"core_reset_commit", test_core_reset_commit},
    {"core_reset_aligned", [](Bench& b) { test_core_reset_sweep(b, false); }},
    {"core_reset_skewed", [](Bench& b) { test_core_reset_sweep(b, true); }},
};

}  // namespace
