// ============================================================================
// tests_commit.cpp: settings commit tests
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

constexpr int KIND_EDITED = 0, KIND_SKIPPED = 1, KIND_ERRORED = 2;

// ----------------------------------------------------------------------------
// Late copy of a dropped commit
// ----------------------------------------------------------------------------
// Each trial writes GO to one port with the shadow unchanged, stops that port's receive clock a chosen
// number of receive edges after the core edge that ends the write, lets the timer drop the commit, writes
// other settings to the shadow without a commit and places one frame in receive cycle 0 to 7 after the
// resume. The copy of a commit is made at the third or fourth receive edge after that core edge, so stops
// after one to four edges freeze the request before, across and after its crossing.
constexpr int LATE_EDGES = 4;
constexpr int LATE_CYCLES = 8;
constexpr int LATE_ROUNDS = 2;
constexpr uint64_t LATE_STOP_FS = 3 * US_FS;
constexpr int BUSY_POLLS = 400;

struct LateTrial {
  StaleTrial placement;
  int edges = 0;                  // receive edges from the GO edge to the stop
  uint64_t go_fs = 0;             // core edge that ends the GO write
  bool dropped = false;
  uint32_t rises[3] = {0, 0, 0};  // counters of the port over the placed frame
  size_t check_id = 0;            // frame sent after A is committed again
};

// Settings A edit every event type by the asymmetry alone, which needs no ingress time. Settings B pass
// every type and add another asymmetry to types 0 and 1, so a frame handled with B either leaves unedited
// without an error character or carries the wrong asymmetry.
Settings rx_a() { return make_settings(0x2400, 0x1357, PASS, true); }

Settings rx_b() {
  Settings settings = make_settings(0x5100, -0x2468, PASS);
  settings.actions[0].asym = true;
  settings.actions[1].asym = true;
  return settings;
}

// the shadow holds one asymmetry for both directions
Settings tx_of(const Settings& rx) { return make_settings(0, rx.asym, PASS); }

using Outcome = frame_bytes::Passage;

Outcome frame_outcome(Bench& b, int port, size_t send_id, const Segment** where = nullptr,
                      size_t* start_index = nullptr) {
  Outcome outcome;
  const PathState& path = b.path(true, port);
  for (const Segment& segment : path.segments) {
    for (const StartInfo& start : segment.starts) {
      if (start.send_id != send_id) continue;
      if (where) *where = &segment;
      if (start_index) *start_index = start.index;
      const size_t end = std::min(segment.in.size(), start.index + 2048 / 8 + 4);
      const std::vector<Word> in(segment.in.begin() + start.index, segment.in.begin() + end);
      if (start.index + LATENCY >= segment.out.size()) return outcome;
      const size_t out_end = std::min(segment.out.size(), end + LATENCY);
      const std::vector<Word> out(segment.out.begin() + start.index + LATENCY, segment.out.begin() + out_end);
      return frame_bytes::compare_first(in, out, true);
    }
  }
  return outcome;
}

// which settings the model must be given to reproduce the frame's output words
std::string matching(Bench& b, int port, size_t send_id, const Settings& settings_a, const Settings& settings_b) {
  const PathState& path = b.path(true, port);
  for (const Segment& segment : path.segments) {
    for (const StartInfo& start : segment.starts) {
      if (start.send_id != send_id || start.index + LATENCY >= segment.out.size()) continue;
      const size_t length = std::min<size_t>(40, segment.out.size() - start.index - LATENCY);
      const std::vector<Word> in(segment.in.begin() + start.index, segment.in.begin() + start.index + length);
      std::string names;
      for (int choice = 0; choice < 3; ++choice) {
        auto sampler = [&](size_t) {
          agr_model::Sample point = b.frame_sample(path, segment, start.index);
          point.settings_valid = choice != 0;
          if (choice == 1) point.settings = settings_a;
          if (choice == 2) point.settings = settings_b;
          return point;
        };
        const auto result = agr_model::run_path_detail(true, in, sampler, MAX_VLAN).result;
        bool equal = result.out.size() == length;
        for (size_t k = 0; k < length && equal; ++k) {
          const Word& seen = segment.out[start.index + LATENCY + k];
          equal = seen.data == result.out[k].data && seen.ctrl == result.out[k].ctrl;
        }
        if (!equal) continue;
        const char* labels[3] = {"invalid settings", "settings A", "settings B"};
        names += std::string(names.empty() ? "" : " or ") + labels[choice];
      }
      return names.empty() ? "no settings" : names;
    }
  }
  return "no settings";
}

std::string describe(const Outcome& outcome) {
  if (!outcome.found) return "not found whole at the output";
  if (outcome.error_char) return outcome.changed ? "edited and given the error character" : "error character, no edit";
  return outcome.changed ? "edited, no error character" : "passed unedited, no error character";
}

void check_late_copy(Bench& b, const std::vector<LateTrial>& trials, const Settings& settings_a,
                     const Settings& settings_b) {
  size_t number = 0;
  for (const LateTrial& trial : trials) {
    const int port = trial.placement.port;
    char what[160];
    std::snprintf(what, sizeof(what), "late copy trial %zu, port %d, stop %d receive edges after GO", number++,
                  port, trial.edges);

    // placement and the phase of the GO edge against the receive clock
    const Segment* segment = nullptr;
    size_t index = 0;
    const Outcome placed = frame_outcome(b, port, trial.placement.send_id, &segment, &index);
    int seen_cycle = -100;
    double lead_ns = -1;
    if (segment) {
      seen_cycle = stale_cycle(trial.placement, *segment, index);
      for (uint64_t edge : segment->time_fs) {
        if (edge > trial.go_fs) {
          lead_ns = static_cast<double>(edge - trial.go_fs) * 1e-6;
          break;
        }
      }
    }
    const Outcome check = frame_outcome(b, port, trial.check_id);
    const std::string model = matching(b, port, trial.placement.send_id, settings_a, settings_b);
    const std::string check_model = matching(b, port, trial.check_id, settings_a, settings_b);

    std::printf("%s (first receive edge %.3f ns after the GO edge): commit %s; frame aimed at receive cycle %d, "
                "sampled in %d: %s (the model with %s gives it), CNT_EDITED +%u CNT_SKIPPED +%u CNT_ERRORED +%u; "
                "next frame after the recommit: %s (%s)\n",
                what, lead_ns, trial.dropped ? "dropped" : "completed", trial.placement.cycle, seen_cycle,
                describe(placed).c_str(), model.c_str(), trial.rises[KIND_EDITED], trial.rises[KIND_SKIPPED],
                trial.rises[KIND_ERRORED], describe(check).c_str(), check_model.c_str());

    if (seen_cycle != trial.placement.cycle) {
      b.fail(std::string(what) + ": the start fell in receive cycle " + std::to_string(seen_cycle) + ", aimed at " +
             std::to_string(trial.placement.cycle) + " (testbench placement)");
      continue;
    }
    if (trial.dropped) cover::hit("commit.drop_stopped");

    // a dropped commit leaves the settings invalid, a completed one keeps A
    const bool expect_error = trial.dropped;
    const uint32_t expected_rises[3] = {expect_error ? 0u : 1u, 0u, expect_error ? 1u : 0u};
    if (!placed.found || placed.error_char != expect_error || placed.changed == expect_error) {
      b.fail(std::string(what) + ": frame in receive cycle " + std::to_string(seen_cycle) + " after the resume " +
             describe(placed) + ", expected " +
             (expect_error ? "the error character without an edit, because the dropped commit leaves the "
                             "ingress settings invalid"
                           : "an edit with settings A, because the commit completed"));
    }
    for (int kind = 0; kind < 3; ++kind) {
      if (trial.rises[kind] == expected_rises[kind]) continue;
      const char* names[3] = {"CNT_EDITED", "CNT_SKIPPED", "CNT_ERRORED"};
      char text[240];
      std::snprintf(text, sizeof(text), "%s: %s rose by %u over the frame, expected %u", what, names[kind],
                    trial.rises[kind], expected_rises[kind]);
      b.fail(text);
    }
    if (!check.found || check.error_char || !check.changed || check_model != "settings A") {
      b.fail(std::string(what) + ": frame after settings A were committed again " + describe(check) + " (the "
             "model with " + check_model + " gives it), expected an edit with settings A");
    }
  }
}

void test_late_copy(Bench& b) {
  const Settings settings_a = rx_a(), settings_b = rx_b();
  const double ppm[] = {35, -70, 80, -20, 55, -45, 15, -95};
  for (int port = 0; port < NUM_PORTS; ++port) b.set_rx_ppm(port, ppm[port % 8]);
  b.run_core(24);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx_of(settings_a), settings_a);

  std::vector<Frame> frames = load_frames("l2_events");
  const auto udp4 = load_frames("udp4_events");
  frames.insert(frames.end(), udp4.begin(), udp4.end());
  auto trials = std::make_shared<std::vector<LateTrial>>();

  for (int number = 0; number < LATE_ROUNDS * LATE_EDGES * LATE_CYCLES; ++number) {
    LateTrial trial;
    trial.edges = 1 + number % LATE_EDGES;
    trial.placement.cycle = (number / LATE_EDGES) % LATE_CYCLES;
    trial.placement.port = (number + number / LATE_EDGES) % NUM_PORTS;
    trial.placement.stop = true;
    const int port = trial.placement.port;
    const std::string what = "late copy trial " + std::to_string(number);
    PathState& path = b.path(true, port);
    b.quiesce(20);
    b.expect_write(REG_RX_DROPPED, 1u << port, true, what + ": RX_DROPPED clear");
    b.expect_write(REG_IRQ_STATUS, IRQ_COMMIT_DROP, true, what + ": IRQ_STATUS clear");
    uint32_t counters[3];
    for (int kind = 0; kind < 3; ++kind) counters[kind] = b.read(counter_reg(port, kind));

    // GO with the shadow holding A, which applies the egress part at once
    b.write_shadow(port, tx_of(settings_a), settings_a);
    b.expect_write(REG_SET_COMMIT, 1, true, what + ": GO");
    trial.go_fs = b.now_fs();
    b.settings_change(false, port, b.now(), true, tx_of(settings_a));
    const uint64_t go_cycle = path.cycle;
    trial.placement.send_id = place_frame(b, port, frames[(7 * number) % frames.size()],
                                          go_cycle + trial.edges + trial.placement.cycle, (number >> 1) & 1);

    // stops of random length also move the receive clock's phase against the core clock
    b.run_until([&] { return path.cycle >= go_cycle + trial.edges; }, 40);
    trial.placement.event_fs = b.now_fs();
    const uint64_t stop_fs = LATE_STOP_FS + 1000 * (b.rng() % 2560);
    b.stop_rx(port, stop_fs);

    uint32_t busy = 1;
    for (int poll = 0; poll < BUSY_POLLS && (busy & 1); ++poll) busy = b.read(REG_SET_COMMIT);
    if (busy & 1) {
      b.fail(what + ": SET_COMMIT.BUSY still set while the receive clock is stopped, expected the timer to "
             "drop the commit after 256 core cycles");
    }
    const uint64_t idle_ps = b.now();
    const uint32_t dropped = b.read(REG_RX_DROPPED);
    const uint32_t irq = b.read(REG_IRQ_STATUS);
    trial.dropped = (dropped >> port) & 1;
    if (dropped != (trial.dropped ? 1u << port : 0u) || ((irq & IRQ_COMMIT_DROP) != 0) != trial.dropped) {
      char text[240];
      std::snprintf(text, sizeof(text), "%s: RX_DROPPED 0x%02x and IRQ_STATUS 0x%03x after BUSY cleared, "
                    "expected at most bit %d and COMMIT_DROP together", what.c_str(), dropped, irq, port);
      b.fail(text);
    }
    if (!trial.dropped && trial.edges <= 2) {
      b.fail(what + ": the commit completed, though the receive clock stopped before the third receive edge "
             "after GO, at which the copy is made at the earliest");
    }

    // The drop happened at a core edge before this read, and no receive edge of the port lies between
    // them, so the frames after the resume see the settings invalid from here.
    if (trial.dropped) b.settings_change(true, port, idle_ps, false, Settings{});

    // other settings in the shadow, not committed
    b.write_shadow(port, tx_of(settings_b), settings_b);
    if (b.now_fs() >= trial.placement.event_fs + stop_fs) {
      b.fail(what + ": the shadow write ended after the receive clock resumed (testbench timing)");
    }
    b.quiesce(80);
    const uint32_t status = b.read(REG_PORT_STATUS);
    if (trial.dropped && ((status >> (16 + port)) & 1)) {
      char text[200];
      std::snprintf(text, sizeof(text), "%s: PORT_STATUS 0x%08x after the dropped commit, expected RX_VALID[%d] "
                    "clear until a later commit completes", what.c_str(), status, port);
      b.fail(text);
    }
    for (int kind = 0; kind < 3; ++kind) trial.rises[kind] = b.read(counter_reg(port, kind)) - counters[kind];
    b.read_counters();

    // A again, and one frame that must be edited with it
    b.expect_write(REG_RX_DROPPED, 1u << port, true, what + ": RX_DROPPED clear");
    b.commit(port, tx_of(settings_a), settings_a);
    b.send(true, port, Send{frames[(5 * number + 3) % frames.size()]});
    trial.check_id = path.sends.size() + path.queue.size() - 1;
    b.quiesce();
    b.read_counters();
    trials->push_back(trial);
  }
  b.final_checks.push_back([&b, trials, settings_a, settings_b] {
    check_late_copy(b, *trials, settings_a, settings_b);
  });
}

const RegisterTest registered[] = {
    {"commit_late_copy", test_late_copy},
};

}  // namespace
