// ============================================================================
// tests_queue.cpp: queue, event unit, counter and interrupt tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>

#include "bench.h"
#include "tsq_model.h"

using namespace bench;
using agr_model::Timeline;
using agr_model::TsqTag;
using agr_model::Units;

namespace {


// ----------------------------------------------------------------------------
// Bounds
// ----------------------------------------------------------------------------
// Ingress entries are compared with the ideal follower time: the follower bound of 2.56 ns, the
// rounding to the nanosecond and the 2^-8 ns truncation of the intake subtraction.
constexpr double INGRESS_TOLERANCE_NS = 2.56 + 0.5 + 0.01;

// event capture against the harness's own edge time: I/2 + 0.5 ns + 1/128 ns without a slew, as the
// specification bounds it
constexpr double EVENT_MARGIN_NS = 0.5 + 1.0 / 128;

// core cycles after a frame's last word, or after an event edge, in which its entry may be taken in
constexpr size_t INTAKE_CYCLES = 48;

// cycles by which the step epoch sampled for a frame or an event may trail the core's own
constexpr size_t EPOCH_LAG = 8;

constexpr size_t NONE = ~size_t{0};

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
struct Pop {
  uint64_t ps;
  size_t epoch;
  uint64_t edge;  // core edge that completed the TSQ_TAG read
  uint32_t tag;
  uint32_t time;
};

struct Drain {
  uint64_t ps;
  size_t epoch;
  uint32_t drops;
};

struct Expected {
  size_t epoch = NONE;
  TsqTag tag;
  int kind = 0;             // 0 egress, 1 ingress, 2 event
  uint32_t word = 0;        // egress: exact time word
  agr_model::Sample sample; // ingress
  Units event_time = 0;     // event: true time of the edge
  double tolerance = 0;     // event: bound of the capture error in ns
  size_t first = 0;         // sample or capture cycle
  size_t last = 0;          // latest intake cycle
  uint64_t intake_ps = 0;   // time of the latest intake edge
  bool optional = false;
  std::string what;
};

struct EventEdge {
  uint64_t ps;
  int input;
  bool level;
  size_t epoch = NONE;  // core epoch and the cycle ended by the edge E_a that took the change
  size_t cycle = 0;
};

struct Control {
  size_t epoch;
  size_t from;  // first cycle in which an edge is seen with this EVENT_CTRL
  uint32_t value;
};

struct Level {
  size_t epoch;
  size_t cycle;   // core cycle from which the new level is visible
  uint64_t edge;  // core edge number that set it
  bool level;
};

struct QueueState {
  explicit QueueState(Bench& bench) : b(bench) {}
  Bench& b;
  std::vector<Pop> pops;
  std::vector<Drain> drains;
  std::vector<std::pair<uint64_t, uint64_t>> optional;
  std::vector<std::vector<uint8_t>> step_epoch;  // per core epoch and cycle

  // event inputs
  std::deque<EventEdge> pending;
  std::vector<EventEdge> applied;
  std::vector<Control> event_ctrl;
  bool level[2] = {false, false};

  // outputs
  std::vector<Level> pps, strobe, irq;
  bool last_pps = false, last_strobe = false, last_irq = false;

  // statistics
  size_t matched[3] = {0, 0, 0};
  size_t expected[3] = {0, 0, 0};
  size_t missing = 0;

  void monitor();
  void check();
  bool window(const Expected& x, size_t intake, size_t sampled, bool step) const;
  bool fits(const Expected& x, const Pop& pop, std::string* why) const;
  void frame_entries(std::vector<Expected>* out);
  void event_entries(std::vector<Expected>* out);
  bool is_optional(uint64_t ps) const {
    for (const auto& span : optional) {
      if (ps >= span.first && ps <= span.second) return true;
    }
    return false;
  }
  Timeline timeline(size_t epoch) const {
    const CoreEpoch& core = b.epochs()[epoch];
    return Timeline(core.res, core.tod, core.time);
  }
  size_t epoch_of(uint64_t ps) const {
    for (size_t e = 0; e < b.epochs().size(); ++e) {
      if (timeline(e).covers(ps)) return e;
    }
    return NONE;
  }
};

// ----------------------------------------------------------------------------
// Per-cycle monitor
// ----------------------------------------------------------------------------
void QueueState::monitor() {
  const bool running = !b.core_in_reset();
  const size_t epoch = b.epochs().size() - 1;
  const size_t cycle = running ? b.phc_cycle() - 1 : 0;
  while (!pending.empty() && pending.front().ps < b.now()) {
    EventEdge edge = pending.front();
    pending.pop_front();
    b.set_event(edge.input, edge.level);
    if (running) {
      edge.epoch = epoch;
      edge.cycle = cycle;
    }
    applied.push_back(edge);
  }
  if (!running) {
    last_pps = last_strobe = last_irq = false;
    return;
  }

  if (step_epoch.size() <= epoch) step_epoch.resize(epoch + 1);
  std::vector<uint8_t>& epochs = step_epoch[epoch];
  epochs.resize(cycle + 1);
  epochs[cycle] = static_cast<uint8_t>((b.phc().read(cycle, REG_PHC_STATUS, nullptr) >> 4) & 3);

  auto note = [&](std::vector<Level>& list, bool& last, bool now) {
    if (now != last) list.push_back(Level{epoch, cycle, b.core_cycle(), now});
    last = now;
  };
  note(pps, last_pps, b.pps_out());
  note(strobe, last_strobe, b.strobe_out());
  note(irq, last_irq, b.irq_out());
}

// ----------------------------------------------------------------------------
// Expected entries
// ----------------------------------------------------------------------------
void QueueState::frame_entries(std::vector<Expected>* out) {
  for (int index = 0; index < NUM_PATHS; ++index) {
    const bool ingress = index >= NUM_PORTS;
    PathState& state = b.path(ingress, index % NUM_PORTS);
    for (Segment& segment : state.segments) {
      if (segment.in.empty()) continue;
      auto sampler = [&](size_t at) { return b.frame_sample(state, segment, at); };
      const auto detail = agr_model::run_path_detail(ingress, segment.in, sampler, MAX_VLAN);
      const auto views = split_frames(segment.in);
      size_t view = 0;
      for (const agr_model::FrameInfo& frame : detail.frames) {
        if (frame.cls == 0 || (frame.count != 1 && frame.count != 2)) continue;
        const agr_model::Sample sample = sampler(frame.start);
        if (!sample.settings_valid || !sample.settings.actions[frame.msg_type & 3].enqueue) continue;
        while (view < views.size() && views[view].start_index < frame.start) view++;
        if (view >= views.size() || views[view].start_index != frame.start) continue;
        const agr_model::PtpFields fields = agr_model::ptp_fields(views[view].bytes, MAX_VLAN);

        Expected x;
        x.kind = ingress ? 1 : 0;
        x.tag.port = state.port;
        x.tag.ingress = ingress;
        x.tag.msg_type = frame.msg_type & 3;
        x.tag.domain = fields.domain;
        x.tag.seq_id = fields.seq_id;
        const size_t words = (frame.length + 16) / 8 + 1;
        const uint64_t start_ps = segment.time[frame.start];
        char text[160];
        std::snprintf(text, sizeof(text), "%s frame seq 0x%04x entered %llu ps", state.name.c_str(),
                      fields.seq_id, static_cast<unsigned long long>(start_ps));
        x.what = text;
        if (ingress) {
          x.sample = sample;
          x.epoch = epoch_of(start_ps);
          if (x.epoch == NONE) {
            x.optional = true;
          } else {
            x.first = timeline(x.epoch).cycle_at(start_ps);
          }
        } else {
          x.epoch = static_cast<size_t>(segment.epoch);
          x.word = agr_model::egress_time_word(sample);
          x.first = frame.start + LATENCY;
        }
        x.last = x.first + words + INTAKE_CYCLES;
        if (x.epoch != NONE) {
          const Timeline line = timeline(x.epoch);
          if (x.last >= line.cycles()) {
            x.optional = true;
            x.last = line.cycles() - 1;
          }
          x.intake_ps = line.time(x.last);
        }
        if (is_optional(start_ps) || !frame.terminated) x.optional = true;
        out->push_back(x);
      }
    }
  }
}

void QueueState::event_entries(std::vector<Expected>* out) {
  bool previous[2] = {false, false};
  for (const EventEdge& edge : applied) {
    const bool was = previous[edge.input];
    previous[edge.input] = edge.level;
    if (was == edge.level || edge.epoch == NONE) continue;

    // the change is seen in cycle a + 1, a being the cycle begun by the edge that took it
    const size_t a = edge.cycle + 1;
    uint32_t control = 0;
    for (const Control& change : event_ctrl) {
      if (change.epoch == edge.epoch && change.from <= a + 1) control = change.value;
    }
    const bool enabled = (control >> edge.input) & 1;
    const bool fall = (control >> (2 + edge.input)) & 1;
    if (!enabled || edge.level == fall || a + 1 <= 3) continue;

    Expected x;
    x.kind = 2;
    x.tag.kind = true;
    x.tag.port = edge.input;
    x.epoch = edge.epoch;
    char text[120];
    std::snprintf(text, sizeof(text), "event input %d %s edge at %llu ps", edge.input,
                  edge.level ? "rising" : "falling", static_cast<unsigned long long>(edge.ps));
    x.what = text;
    const Timeline line = timeline(x.epoch);
    if (a + 2 >= line.cycles()) continue;
    x.word = line.capture_word(a);
    x.tolerance = static_cast<double>(line.incr8(a + 1)) / 512.0 + EVENT_MARGIN_NS;
    x.event_time = line.tod_at(edge.ps);
    x.first = a + 1;
    x.last = a + 2 + INTAKE_CYCLES;
    if (x.last >= line.cycles()) {
      x.optional = true;
      x.last = line.cycles() - 1;
    }
    x.intake_ps = line.time(x.last);
    if (is_optional(edge.ps)) x.optional = true;
    out->push_back(x);
  }
}

// ----------------------------------------------------------------------------
// Matching
// ----------------------------------------------------------------------------
// STEP: the epoch at intake differs from the epoch sampled with the frame or the event
bool QueueState::window(const Expected& x, size_t intake, size_t sampled, bool step) const {
  const std::vector<uint8_t>& epochs = step_epoch[x.epoch];
  if (intake >= epochs.size() || sampled >= epochs.size()) return false;
  return (epochs[intake] != epochs[sampled]) == step;
}

bool QueueState::fits(const Expected& x, const Pop& pop, std::string* why) const {
  TsqTag want = x.tag;
  const TsqTag got = agr_model::unpack_tag(pop.tag);
  want.step = got.step;
  if (agr_model::pack_tag(want) != pop.tag) {
    *why = "tag";
    return false;
  }
  const Timeline line = timeline(x.epoch);
  const size_t low = x.first > EPOCH_LAG ? x.first - EPOCH_LAG : 0;

  if (x.kind == 0) {
    if (pop.time != x.word) {
      *why = "time";
      return false;
    }
    for (size_t k = x.first; k <= x.last; ++k) {
      for (size_t j = low; j <= x.first; ++j) {
        if (window(x, k, j, got.step)) return true;
      }
    }
    *why = "STEP";
    return false;
  }

  // event entries: the rule's time exactly, and within the bound of the true edge time
  if (x.kind == 2) {
    const double error = agr_model::time_word_error(pop.time, x.event_time);
    if (pop.time != x.word || std::fabs(error) > x.tolerance) {
      char text[120];
      std::snprintf(text, sizeof(text), "time (rule gives 0x%08x, %.3f ns from the edge)", x.word, error);
      *why = text;
      return false;
    }
    for (size_t k = x.first + 1; k <= x.last; ++k) {
      if (window(x, k, x.first, got.step)) return true;
    }
    *why = "STEP";
    return false;
  }

  // ingress entries: some intake cycle must give both the time and the STEP flag
  double best = 1e30;
  for (size_t k = x.first; k <= x.last; ++k) {
    const double error =
        agr_model::time_word_error(pop.time, agr_model::ingress_time(x.sample, line.tod(k), line.res(k)));
    bool step_ok = false;
    for (size_t j = low; j <= x.first && !step_ok; ++j) step_ok = window(x, k, j, got.step);
    if (std::fabs(error) < std::fabs(best)) best = error;
    if (std::fabs(error) <= INGRESS_TOLERANCE_NS && step_ok) return true;
  }
  char text[80];
  std::snprintf(text, sizeof(text), "time off by %.3f ns or STEP", best);
  *why = text;
  return false;
}

void QueueState::check() {
  std::vector<Expected> expected_list;
  frame_entries(&expected_list);
  event_entries(&expected_list);

  // per core epoch and source, in order
  std::map<std::tuple<size_t, int, int>, std::vector<size_t>> sources;
  for (size_t k = 0; k < expected_list.size(); ++k) {
    const Expected& x = expected_list[k];
    if (x.epoch == NONE) continue;
    sources[{x.epoch, x.kind, x.tag.port}].push_back(k);
  }
  for (auto& source : sources) {
    std::stable_sort(source.second.begin(), source.second.end(), [&](size_t a, size_t c) {
      return expected_list[a].first < expected_list[c].first;
    });
  }
  std::map<std::tuple<size_t, int, int>, size_t> cursor;
  std::vector<bool> found(expected_list.size(), false);
  size_t reported = 0;
  for (const Pop& pop : pops) {
    if ((pop.time & 0x3FFFFFFF) >= 1000000000) {
      b.fail("queue entry popped at " + std::to_string(pop.ps) + " ps with tag " + std::to_string(pop.tag) +
             " reads " + std::to_string(pop.time & 0x3FFFFFFF) + " ns, not below 10^9");
    }
    const TsqTag tag = agr_model::unpack_tag(pop.tag);
    const int kind = tag.kind ? 2 : (tag.ingress ? 1 : 0);
    const auto key = std::make_tuple(pop.epoch, kind, tag.port);
    const auto& list = sources[key];
    size_t& at = cursor[key];
    std::string why = "no entry expected from this source";
    size_t hit = NONE;
    for (size_t k = at; k < list.size() && hit == NONE; ++k) {
      const Expected& x = expected_list[list[k]];
      if (x.intake_ps > pop.ps + 200000) break;
      std::string reason;
      if (fits(x, pop, &reason)) {
        hit = k;
      } else if (k == at) {
        why = "first outstanding " + x.what + " differs in " + reason;
      }
    }
    if (hit == NONE) {
      if (++reported <= 6) {
        char text[400];
        std::snprintf(text, sizeof(text),
                      "queue entry popped at %llu ps, tag 0x%08x time 0x%08x, matches no frame or "
                      "event in order (%s)",
                      static_cast<unsigned long long>(pop.ps), pop.tag, pop.time, why.c_str());
        b.fail(text);
      }
      continue;
    }
    found[list[hit]] = true;
    matched[kind]++;
    at = hit + 1;
  }
  if (reported > 6) b.fail(std::to_string(reported) + " popped entries matched nothing in all");

  // every entry taken in before a drain was popped or counted in TSQ_DROPS
  for (size_t epoch = 0; epoch < b.epochs().size(); ++epoch) {
    const Drain* last = nullptr;
    for (const Drain& drain : drains) {
      if (drain.epoch == epoch) last = &drain;
    }
    if (!last) continue;
    size_t must = 0, may = 0;
    std::string first_missing;
    for (size_t k = 0; k < expected_list.size(); ++k) {
      const Expected& x = expected_list[k];
      if (x.epoch != epoch || x.intake_ps >= last->ps) continue;
      expected[x.kind]++;
      if (found[k]) continue;
      if (x.optional) {
        may++;
      } else {
        must++;
        if (first_missing.empty()) first_missing = x.what;
      }
    }
    missing += must;
    if (last->drops < must || last->drops > must + may) {
      char text[400];
      std::snprintf(text, sizeof(text),
                    "core epoch %zu: %zu expected entries were never popped (%zu more may be lost "
                    "to a reset), but TSQ_DROPS reads %u; first missing: %s",
                    epoch, must, may, last->drops, first_missing.empty() ? "none" : first_missing.c_str());
      b.fail(text);
    }
  }
  std::printf("queue: %zu egress, %zu ingress and %zu event entries matched of %zu, %zu, %zu expected; "
              "%zu not popped\n",
              matched[0], matched[1], matched[2], expected[0], expected[1], expected[2], missing);
}

// ----------------------------------------------------------------------------
// Software side
// ----------------------------------------------------------------------------
class Queue {
 public:
  explicit Queue(Bench& bench) : b(bench), state(std::make_shared<QueueState>(bench)) {
    auto shared = state;
    b.core_monitors.push_back([shared] { shared->monitor(); });
    b.final_checks.push_back([shared] { shared->check(); });
  }

  // pops one entry: TSQ_TAG then TSQ_TIME; false on an empty queue
  bool pop(Pop* entry = nullptr) {
    bool err = false;
    const uint32_t tag = b.read(REG_TSQ_TAG, &err);
    const uint64_t edge = b.core_cycle();
    if (entry) entry->edge = edge;
    if (err) {
      if (tag != 0) b.fail("TSQ_TAG read on an empty queue returned " + hex(tag) + ", expected zero");
      return false;
    }
    const uint32_t time = b.read(REG_TSQ_TIME, &err);
    if (err) b.fail("TSQ_TIME read gave PSLVERR");
    Pop record{b.now(), b.epochs().size() - 1, edge, tag, time};
    state->pops.push_back(record);
    if (entry) *entry = record;
    return true;
  }

  // pops until the queue is empty; checks TSQ_STATUS against the entries popped
  size_t drain(bool check_count = true) {
    const uint32_t count = b.read(REG_TSQ_STATUS) & 0x7F;
    size_t popped = 0;
    while (popped < 200 && pop()) popped++;
    if (check_count && popped != count) {
      b.fail("TSQ_STATUS.COUNT read " + std::to_string(count) + " on a quiet queue, but " +
             std::to_string(popped) + " entries were popped before it read empty");
    }
    const uint32_t drops = b.read(REG_TSQ_DROPS);
    state->drains.push_back(Drain{b.now(), b.epochs().size() - 1, drops});
    return popped;
  }

  uint32_t drops() { return b.read(REG_TSQ_DROPS); }

  void optional(uint64_t from, uint64_t to) { state->optional.push_back({from, to}); }

  void event_at(uint64_t ps, int input, bool level) {
    auto& pending = state->pending;
    const auto at = std::upper_bound(pending.begin(), pending.end(), ps,
                                     [](uint64_t t, const EventEdge& e) { return t < e.ps; });
    pending.insert(at, EventEdge{ps, input, level});
  }

  // EVENT_CTRL applies to edges seen from the cycle after its access phase
  void event_ctrl(uint32_t value) {
    b.expect_write(REG_EVENT_CTRL, value, true, "EVENT_CTRL");
    state->event_ctrl.push_back(Control{b.epochs().size() - 1, b.phc_cycle(), value});
  }

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "0x%08x", value);
    return text;
  }

  Bench& b;
  std::shared_ptr<QueueState> state;
};

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
void boot(Bench& b) {
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
}

// one action nibble per messageType: OP from ops, QUEUE and ASYM from the bit masks
Settings actions(uint32_t latency, std::initializer_list<int> ops, uint32_t queue_bits,
                 uint32_t asym_bits = 0, int32_t asym = 0) {
  Settings settings = make_settings(latency, asym, PASS);
  const std::vector<int> list(ops);
  for (size_t type = 0; type < list.size(); ++type) {
    settings.actions[type] = agr_model::Action{((queue_bits >> type) & 1) != 0, list[type],
                                               ((asym_bits >> type) & 1) != 0};
  }
  return settings;
}

// the same actions on every port, with latencies of their own
void commit_all(Bench& b, const Settings& tx, const Settings& rx) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    auto shifted = [port](Settings settings, uint32_t step) {
      settings.latency += step * static_cast<uint32_t>(port);
      return settings;
    };
    b.commit(port, shifted(tx, 0x111), shifted(rx, 0x333));
  }
}

void send_frames(Bench& b, bool ingress, int port, const std::vector<Frame>& frames, size_t count,
                 size_t offset = 0) {
  for (size_t k = 0; k < count; ++k) {
    Send send;
    send.frame = frames[(k + offset) % frames.size()];
    b.send(ingress, port, send);
  }
}

void set_lane(Bench& b, Lane lane) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.path(false, port).plan.lane = lane;
    b.path(true, port).plan.lane = lane;
  }
}

// every follower locked, so that ingress frames carry a valid time
bool wait_locked(Bench& b) {
  const uint32_t all = ((1u << NUM_PORTS) - 1) << 8;
  const uint64_t limit = b.core_cycle() + 20000;
  uint32_t status = 0;
  while (b.core_cycle() < limit) {
    status = b.read(REG_PORT_STATUS);
    if ((status & all) == all) return true;
    b.run_core(100);
  }
  b.fail("PORT_STATUS.RX_LOCKED is " + Queue::hex(status) + " 20000 core cycles after boot, every port "
         "must be locked for ingress entries");
  return false;
}

void expect_drops(Bench& b, Queue& q, uint32_t value, const std::string& what) {
  const uint32_t drops = q.drops();
  if (drops != value) {
    b.fail(what + ": TSQ_DROPS reads " + std::to_string(drops) + ", expected " + std::to_string(value));
  }
}

void expect_count(Bench& b, uint32_t value, const std::string& what) {
  const uint32_t count = b.read(REG_TSQ_STATUS) & 0x7F;
  if (count != value) {
    b.fail(what + ": TSQ_STATUS.COUNT reads " + std::to_string(count) + ", expected " +
           std::to_string(value));
  }
}

// ----------------------------------------------------------------------------
// Line rate
// ----------------------------------------------------------------------------
// Bursts of minimum-size event frames at the minimum gap that fit the queue, then a burst that
// overflows it with no pops, then traffic while software pops.
void line_rate(Bench& b, bool ingress_too) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x2000, {ADD, INSERT, PASS, ADD}, 0xF, 0x1, 0x40),
             actions(0x3000, {SUB, PASS, SUB, PASS}, 0xF));
  if (ingress_too && !wait_locked(b)) return;
  const auto frames = load_frames("tsq_events");
  const int paths = ingress_too ? NUM_PATHS : NUM_PORTS;

  // bursts that fit
  const size_t fit = static_cast<size_t>(std::max(1, TSQ_DEPTH / paths));
  size_t offset = 0;
  for (Lane lane : {Lane::ZERO, Lane::FOUR, Lane::ALTERNATE}) {
    set_lane(b, lane);
    for (int round = 0; round < 2; ++round) {
      for (int port = 0; port < NUM_PORTS; ++port) {
        send_frames(b, false, port, frames, fit, offset + port);
        if (ingress_too) send_frames(b, true, port, frames, fit, offset + 2 * port + 1);
      }
      offset += fit;
      b.quiesce(200);
      const size_t popped = q.drain();
      if (popped != fit * paths) {
        b.fail("burst of " + std::to_string(fit * paths) + " entries: " + std::to_string(popped) +
               " popped");
      }
      expect_drops(b, q, 0, "burst that fits the queue");
    }
  }

  // a full queue refuses every further entry and counts it
  const size_t over = fit + 6;
  for (int port = 0; port < NUM_PORTS; ++port) {
    send_frames(b, false, port, frames, over, port);
    if (ingress_too) send_frames(b, true, port, frames, over, port + 3);
  }
  b.quiesce(200);
  expect_count(b, static_cast<uint32_t>(std::min<size_t>(TSQ_DEPTH, over * paths)), "queue after an overflow");
  expect_drops(b, q, static_cast<uint32_t>(over * paths - std::min<size_t>(TSQ_DEPTH, over * paths)),
               "queue after an overflow");
  q.drain();

  // software pops while frames stream
  set_lane(b, Lane::RANDOM);
  for (int port = 0; port < NUM_PORTS; ++port) {
    send_frames(b, false, port, frames, 60, 5 * port);
    if (ingress_too) send_frames(b, true, port, frames, 60, 7 * port);
  }
  for (int k = 0; k < 3000 && !b.traffic_idle(); ++k) q.pop();
  b.quiesce(200);
  q.drain();
  b.read_counters();
}

void test_tsq_egress_line_rate(Bench& b) { line_rate(b, false); }

void test_tsq_line_rate(Bench& b) { line_rate(b, true); }

// the egress line-rate test on a build of another depth
void depth_test(Bench& b, int depth) {
  if (TSQ_DEPTH != depth) {
    b.fail("this test runs only on the TSQ_DEPTH = " + std::to_string(depth) + " build");
    return;
  }
  b.run_core(24);
  b.expect_read(REG_CONFIG, NUM_PORTS | (MAX_VLAN << 4) | (static_cast<uint32_t>(depth) << 8),
                "CONFIG of the TSQ_DEPTH = " + std::to_string(depth) + " build");
  line_rate(b, false);
}

// ----------------------------------------------------------------------------
// UDP/IPv6 without a trailer: unedited, queued and counted as skipped
// ----------------------------------------------------------------------------
void test_tsq_udp6_skipped(Bench& b) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x1234, {ADD, INSERT, ADD, INSERT}, 0xF), actions(0x800, {PASS, PASS, PASS, PASS}, 0));
  std::vector<Frame> frames;
  for (const Frame& frame : load_frames("udp6_events")) {
    if (frame.name.find("_x0_") != std::string::npos || frame.name.find("_x1_") != std::string::npos) {
      frames.push_back(frame);
    }
  }
  for (const Frame& frame : load_frames("tsq_udp6")) frames.push_back(frame);
  if (frames.empty()) b.fail("no UDP/IPv6 frame without a trailer in the frame sets");
  const size_t each = std::min<size_t>(frames.size(), static_cast<size_t>(std::max(1, TSQ_DEPTH / NUM_PORTS)));
  for (size_t start = 0; start < frames.size(); start += each) {
    for (int port = 0; port < NUM_PORTS; ++port) send_frames(b, false, port, frames, each, start + port);
    b.quiesce(200);
    q.drain();
  }
  b.read_counters();
  expect_drops(b, q, 0, "UDP/IPv6 without a trailer");
}

// ----------------------------------------------------------------------------
// TSQ_TAG read against a push, and reads on an empty queue
// ----------------------------------------------------------------------------
// The push edge of a lone egress frame is found from o_irq with only TSQ_PUSH enabled. Each trial
// then starts the same frame and reads TSQ_TAG so that the read's edge falls a few cycles either
// side of that push edge.
uint64_t start_frame(Bench& b, const Frame& frame) {
  PathState& path = b.path(false, 0);
  const size_t before = path.starts_driven;
  Send send;
  send.frame = frame;
  send.lane4 = 0;
  b.send(false, 0, send);
  b.run_until([&] { return path.starts_driven > before; }, 400);
  return b.core_cycle();
}

uint64_t next_irq_rise(Queue& q, uint64_t after) {
  for (const Level& level : q.state->irq) {
    if (level.level && level.edge > after) return level.edge;
  }
  return 0;
}

void test_tsq_pop_race(Bench& b) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x1000, {ADD, ADD, ADD, ADD}, 0xF), actions(0, {PASS, PASS, PASS, PASS}, 0));
  const auto frames = load_frames("tsq_events");
  const Frame& frame = frames.front();

  // a read of the empty queue answers zero with PSLVERR and pops nothing
  bool err = false;
  const uint32_t empty = b.read(REG_TSQ_TAG, &err);
  if (!err || empty != 0) b.fail("TSQ_TAG on an empty queue after reset: " + Queue::hex(empty) + " PSLVERR " +
                                 std::to_string(err) + ", expected zero with PSLVERR");
  b.expect_read(REG_TSQ_TIME, 0, "TSQ_TIME before any pop");

  // calibration
  b.expect_write(REG_IRQ_ENABLE, IRQ_TSQ_PUSH, true, "IRQ_ENABLE");
  const uint64_t start = start_frame(b, frame);
  b.run_core(200);
  const uint64_t push = next_irq_rise(q, start);
  if (push == 0) {
    b.fail("no o_irq rise from TSQ_PUSH after a queued egress frame");
    return;
  }
  const uint64_t lead = push - start;
  Pop first;
  if (!q.pop(&first)) b.fail("calibration frame left no entry");

  // the empty read does not touch TSQ_TIME
  b.read(REG_TSQ_TAG, &err);
  b.expect_read(REG_TSQ_TIME, first.time, "TSQ_TIME after a read of the empty queue");
  b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");

  // a TSQ_TAG access takes two cycles after the request: find the request delay for each offset
  int same_empty = 0, same_full = 0;
  for (int prefilled = 0; prefilled < 2; ++prefilled) {
    for (int delta = -3; delta <= 3; ++delta) {
      Pop head{};
      if (prefilled) {
        start_frame(b, frame);
        b.run_core(lead + 40);
        b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");
      }
      const uint64_t begin = start_frame(b, frame);
      const int64_t wait = static_cast<int64_t>(lead) + delta - 3;
      if (wait > 0) b.run_core(static_cast<uint64_t>(wait));
      const bool got = q.pop(&head);
      b.run_core(80);
      const uint64_t push_edge = next_irq_rise(q, begin) ? next_irq_rise(q, begin) : begin + lead;
      if (push_edge != begin + lead) {
        b.fail("TSQ_PUSH rose " + std::to_string(push_edge - begin) + " edges after the start, " +
               std::to_string(lead) + " in calibration");
      }
      const int64_t offset = static_cast<int64_t>(head.edge) - static_cast<int64_t>(push_edge);
      if (offset == 0) (prefilled ? same_full : same_empty)++;
      const bool expect_entry = prefilled || offset > 0;
      char text[200];
      std::snprintf(text, sizeof(text), "TSQ_TAG read at edge %+lld from the push (%s queue)",
                    static_cast<long long>(offset), prefilled ? "one-entry" : "empty");
      if (got != expect_entry) {
        b.fail(std::string(text) + (got ? ": returned an entry" : ": returned empty"));
      }
      expect_count(b, got && !prefilled ? 0 : 1, text);
      q.drain();
      b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");
    }
  }
  if (same_empty == 0 || same_full == 0) {
    b.fail("no TSQ_TAG read fell on the push edge (empty " + std::to_string(same_empty) + ", one entry " +
           std::to_string(same_full) + ")");
  }
}

// ----------------------------------------------------------------------------
// Interrupts
// ----------------------------------------------------------------------------
// o_irq level visible in the cycle that ends at edge number edge
bool irq_level(Queue& q, uint64_t edge) {
  bool level = false;
  for (const Level& change : q.state->irq) {
    if (change.edge < edge) level = change.level;
  }
  return level;
}

// o_irq against IRQ_STATUS under IRQ_ENABLE, read while no cause fires
void check_irq_line(Bench& b, Queue& q, const std::string& what) {
  const uint32_t enable = b.read(REG_IRQ_ENABLE);
  const uint32_t first = b.read(REG_IRQ_STATUS);
  const uint32_t status = b.read(REG_IRQ_STATUS);
  const bool line = irq_level(q, b.core_cycle());
  if (first == status && line != ((status & enable) != 0)) {
    char text[200];
    std::snprintf(text, sizeof(text), "%s: o_irq %d with IRQ_STATUS 0x%03x and IRQ_ENABLE 0x%03x",
                  what.c_str(), line, status, enable);
    b.fail(text);
  }
}

void expect_status(Bench& b, uint32_t mask, bool set, const std::string& what) {
  const uint32_t status = b.read(REG_IRQ_STATUS);
  if (((status & mask) != 0) != set) {
    char text[200];
    std::snprintf(text, sizeof(text), "%s: IRQ_STATUS 0x%03x, expected bit 0x%x %s", what.c_str(), status,
                  mask, set ? "set" : "clear");
    b.fail(text);
  }
}

// A W1C write whose completing edge falls a few edges either side of the edge at which a cause
// is set: the bit stays set when the two share an edge. cause() starts the event and returns the
// edge from which the set edge is counted; lead is that distance, found by calibration.
void clear_race(Bench& b, Queue& q, uint32_t mask, const std::string& name,
                const std::function<uint64_t()>& cause, const std::function<void()>& after) {
  b.expect_write(REG_IRQ_ENABLE, mask, true, "IRQ_ENABLE");
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
  const uint64_t start = cause();
  b.run_core(200);
  const uint64_t set = next_irq_rise(q, start);
  after();
  if (set == 0) {
    b.fail(name + ": no o_irq rise in calibration");
    return;
  }
  const uint64_t lead = set - start;
  int same = 0;
  for (int delta = -3; delta <= 3; ++delta) {
    b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
    const uint64_t begin = cause();
    const int64_t wait = static_cast<int64_t>(lead) + delta - 3;
    if (wait > 0) b.run_core(static_cast<uint64_t>(wait));
    b.expect_write(REG_IRQ_STATUS, mask, true, name + " clear");
    const uint64_t clear_edge = b.core_cycle();
    b.run_core(100);
    const int64_t offset = static_cast<int64_t>(clear_edge) - static_cast<int64_t>(begin + lead);
    if (offset == 0) same++;
    expect_status(b, mask, offset <= 0, name + " cleared at edge " + std::to_string(offset) + " from its set");
    after();
  }
  if (same == 0) b.fail(name + ": no clear fell on the set edge");
}

void test_tsq_irq(Bench& b) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x1000, {ADD, ADD, ADD, ADD}, 0xF), actions(0, {PASS, PASS, PASS, PASS}, 0));
  const auto frames = load_frames("tsq_events");

  // a push sets TSQ_PUSH, and o_irq follows IRQ_ENABLE
  check_irq_line(b, q, "after reset");
  send_frames(b, false, 1, frames, 1);
  b.quiesce(100);
  expect_status(b, IRQ_TSQ_PUSH, true, "after a push");
  expect_status(b, IRQ_TSQ_DROP, false, "after a push");
  check_irq_line(b, q, "TSQ_PUSH set, not enabled");
  b.expect_write(REG_IRQ_ENABLE, IRQ_TSQ_PUSH, true, "IRQ_ENABLE");
  check_irq_line(b, q, "TSQ_PUSH set and enabled");
  b.expect_write(REG_IRQ_ENABLE, 0x1FF & ~IRQ_TSQ_PUSH, true, "IRQ_ENABLE");
  check_irq_line(b, q, "TSQ_PUSH set, every other cause enabled");
  b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_DROP, true, "IRQ_STATUS clear of another bit");
  expect_status(b, IRQ_TSQ_PUSH, true, "after clearing TSQ_DROP alone");
  b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");
  expect_status(b, IRQ_TSQ_PUSH, false, "after clearing TSQ_PUSH");
  check_irq_line(b, q, "after clearing TSQ_PUSH");

  // a full queue sets TSQ_DROP
  q.drain();
  send_frames(b, false, 2, frames, static_cast<size_t>(TSQ_DEPTH) + 2);
  b.quiesce(100);
  expect_status(b, IRQ_TSQ_DROP, true, "after an overflow");
  b.expect_write(REG_IRQ_ENABLE, IRQ_TSQ_DROP, true, "IRQ_ENABLE");
  check_irq_line(b, q, "TSQ_DROP set and enabled");
  b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_DROP | IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");
  check_irq_line(b, q, "after clearing TSQ_DROP");
  expect_drops(b, q, 2, "after an overflow by two");

  // a clear in the same cycle as a drop leaves TSQ_DROP set
  clear_race(b, q, IRQ_TSQ_DROP, "TSQ_DROP", [&] { return start_frame(b, frames[0]); }, [] {});
  q.drain();

  // and likewise for a push
  clear_race(b, q, IRQ_TSQ_PUSH, "TSQ_PUSH", [&] { return start_frame(b, frames[1]); }, [&] { q.drain(); });
  check_irq_line(b, q, "at the end");
}

// ----------------------------------------------------------------------------
// Counters at line rate
// ----------------------------------------------------------------------------
// Edited, skipped and errored frames of both directions at the minimum gap. The ingress actions
// need no time, so the counts do not depend on the followers.
void test_tsq_counters(Bench& b) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x2345, {ADD, PASS, INSERT, PASS}, 0b0010, 0b1000, 0x20),
             actions(0x1111, {PASS, INSERT, PASS, INSERT}, 0, 0b0101, 0x20));
  std::vector<Frame> frames = load_frames("tsq_events");
  for (const Frame& frame : load_frames("runts")) frames.push_back(frame);
  for (const Frame& frame : load_frames("line_rate")) frames.push_back(frame);
  for (Lane lane : {Lane::ZERO, Lane::FOUR}) {
    set_lane(b, lane);
    for (int round = 0; round < 4; ++round) {
      for (int port = 0; port < NUM_PORTS; ++port) {
        const size_t count = static_cast<size_t>(std::max(1, TSQ_DEPTH / NUM_PORTS));
        send_frames(b, false, port, frames, count, round * count + port);
        send_frames(b, true, port, frames, count, round * count + 3 * port);
      }
      b.quiesce(200);
      q.drain();
      b.read_counters();
    }
  }
  expect_drops(b, q, 0, "counter test");
}

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
void test_tsq_reset_core(Bench& b) {
  Queue q(b);
  boot(b);
  const Settings tx = actions(0x1000, {ADD, INSERT, ADD, PASS}, 0xF);
  const Settings rx = actions(0x2000, {SUB, PASS, SUB, PASS}, 0x5);
  commit_all(b, tx, rx);
  const auto frames = load_frames("tsq_events");
  for (int port = 0; port < NUM_PORTS; ++port) send_frames(b, false, port, frames, 4, port);
  b.quiesce(200);
  q.drain();

  // entries queued and in flight when the reset comes
  for (int port = 0; port < NUM_PORTS; ++port) {
    send_frames(b, false, port, frames, 40, port);
    send_frames(b, true, port, frames, 40, port);
  }
  b.run_core(160);
  const uint64_t begin = b.now();
  b.core_reset(5);
  b.run_until([&] { return b.core_reset_left() == 0; }, 100);

  // the setup phase is in the first cycle after the reset
  bool err = false;
  const uint32_t tag = b.read(REG_TSQ_TAG, &err);
  if (!err || tag != 0) {
    b.fail("TSQ_TAG read in the first cycle after the core reset: " + Queue::hex(tag) + " PSLVERR " +
           std::to_string(err) + ", expected zero with PSLVERR");
  }
  b.expect_read(REG_TSQ_STATUS, 0, "TSQ_STATUS after the core reset");
  b.expect_read(REG_TSQ_DROPS, 0, "TSQ_DROPS after the core reset");
  b.expect_read(REG_TSQ_TIME, 0, "TSQ_TIME after the core reset");
  expect_status(b, 0x1FF, false, "after the core reset");
  b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  q.optional(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  b.quiesce(200);
  q.drain();
  b.read_counters();

  commit_all(b, tx, rx);
  for (int port = 0; port < NUM_PORTS; ++port) send_frames(b, false, port, frames, TSQ_DEPTH / NUM_PORTS, port);
  b.quiesce(200);
  if (q.drain() != static_cast<size_t>(TSQ_DEPTH / NUM_PORTS) * NUM_PORTS) {
    b.fail("entries after the core reset: not every frame queued");
  }
  b.read_counters();
}

// Egress entries keep flowing through a receive reset of one port; that port's ingress entry in
// flight may be lost, and the port re-locks before its ingress entries return.
void test_tsq_reset_rx(Bench& b, int port) {
  Queue q(b);
  boot(b);
  const Settings tx = actions(0x1000, {ADD, INSERT, ADD, PASS}, 0xF);
  const Settings rx = actions(0x2000, {SUB, PASS, SUB, PASS}, 0xF);
  commit_all(b, tx, rx);
  if (!wait_locked(b)) return;
  const auto frames = load_frames("tsq_events");
  for (int other = 0; other < NUM_PORTS; ++other) {
    send_frames(b, false, other, frames, 30, other);
    send_frames(b, true, other, frames, 30, other + 1);
  }
  for (int k = 0; k < 40; ++k) q.pop();
  const uint64_t begin = b.now();
  b.rx_reset(port, 6);
  b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);

  // an access in the first core cycle after the receive reset
  Pop entry{};
  q.pop(&entry);
  q.optional(begin > 100000 ? begin - 100000 : 0, b.now() + 100000);
  b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  for (int k = 0; k < 400 && !b.traffic_idle(); ++k) q.pop();
  b.quiesce(200);
  q.drain();
  b.read_counters();

  // the port's ingress settings were cleared: commit again and wait for the lock
  b.commit(port, tx, rx);
  const uint64_t relock = b.now();
  if (!wait_locked(b)) return;
  q.optional(relock, b.now());
  for (int other = 0; other < NUM_PORTS; ++other) send_frames(b, true, other, frames, TSQ_DEPTH / NUM_PORTS, other);
  b.quiesce(200);
  q.drain();
  b.read_counters();
  expect_drops(b, q, q.state->drains.back().drops, "after the receive reset");
}

// ----------------------------------------------------------------------------
// 1PPS, strobe and event capture
// ----------------------------------------------------------------------------
void load_time(Bench& b, uint64_t seconds, uint32_t nanoseconds, uint32_t command = PHC_LOAD) {
  b.write(REG_PHC_SEC_HI, static_cast<uint32_t>(seconds >> 32) & 0xFFFF);
  b.write(REG_PHC_SEC_LO, static_cast<uint32_t>(seconds));
  b.write(REG_PHC_NSEC, nanoseconds);
  b.write(REG_PHC_CMD, command);
  b.run_until([&] { return (b.read(REG_PHC_STATUS) & 1) == 0; }, 2000);
}

// rises of an output in cycles [from, to) of one core epoch against the expected cycles, and the
// width of each pulse
void check_pulses(Bench& b, const std::vector<Level>& seen, size_t epoch, size_t from, size_t to,
                  const std::vector<size_t>& expected, size_t width, const std::string& name,
                  bool some) {
  std::vector<size_t> rises;
  for (size_t k = 0; k < seen.size(); ++k) {
    const Level& level = seen[k];
    if (level.epoch != epoch || level.cycle < from || level.cycle >= to || !level.level) continue;
    rises.push_back(level.cycle);
    const bool ends = k + 1 < seen.size() && seen[k + 1].epoch == epoch;
    const size_t high = ends ? seen[k + 1].cycle - level.cycle : 0;
    if (ends && high != width) {
      b.fail(name + " rose in cycle " + std::to_string(level.cycle) + " and stayed high " +
             std::to_string(high) + " cycles, expected " + std::to_string(width));
    }
  }
  std::vector<size_t> want;
  for (size_t cycle : expected) {
    if (cycle >= from && cycle < to) want.push_back(cycle);
  }
  if (rises != want) {
    std::string text = name + " in cycles " + std::to_string(from) + " to " + std::to_string(to) + " rose in";
    for (size_t cycle : rises) text += " " + std::to_string(cycle);
    text += rises.empty() ? " none" : "";
    text += ", the rule gives";
    for (size_t cycle : want) text += " " + std::to_string(cycle);
    text += want.empty() ? " none" : "";
    b.fail(text);
  }
  std::printf("%s: %zu rises checked in cycles %zu to %zu\n", name.c_str(), rises.size(), from, to);
  if (some && want.empty()) b.fail(name + ": the test produced no pulse to check in cycles " + std::to_string(from) +
                           " to " + std::to_string(to));
}

// the error of each rise against its target, within the bound of the output edges; r is the largest
// slew amount of the edges around the rise
void check_edge_error(Bench& b, const Timeline& line, size_t cycle, Units target8, const std::string& name) {
  if (cycle < 4 || cycle + 1 >= line.cycles()) return;
  const double incr = static_cast<double>(line.incr8(cycle)) / 256.0;
  double slew = 0;
  for (size_t n = cycle - 3; n <= cycle; ++n) {
    const double change = static_cast<double>(line.t8(n + 1) - line.t8(n)) / 256.0;
    if (std::fabs(change - incr) > 8) return;  // a load or step edge: no bound
    slew = std::max(slew, std::fabs(change - incr));
  }
  slew += 1.0 / 256;
  const double error = static_cast<double>(line.t8(cycle) - target8) / 256.0;
  if (error < -incr / 2 - 2 * slew || error >= incr / 2 + 3 * slew + 1.0 / 64) {
    char text[160];
    std::snprintf(text, sizeof(text), "%s rose in cycle %zu %.3f ns from its target, outside the bound",
                  name.c_str(), cycle, error);
    b.fail(text);
  }
}

// o_pps across a load, a step, a slew, an increment change and the seconds rollover
void test_event_pps(Bench& b) {
  Queue q(b);
  boot(b);
  const size_t epoch = b.epochs().size() - 1;
  const uint32_t width = 5;
  b.expect_write(REG_PPS_WIDTH, width, true, "PPS_WIDTH");
  b.expect_read(REG_PPS_WIDTH, width, "PPS_WIDTH");
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
  const size_t from = b.phc_cycle() + 2;

  // counting through a second after a load
  load_time(b, 5, 999998000);
  b.run_core(1000);
  expect_status(b, IRQ_PPS, true, "after a second passed");
  b.expect_write(REG_IRQ_STATUS, IRQ_PPS, true, "IRQ_STATUS clear");

  // a step forward lands short of the second, which is then counted
  load_time(b, 9, 999990000);
  load_time(b, 0, 8500, PHC_STEP);
  b.run_core(1000);

  // a step that passes over the second gives no pulse
  load_time(b, 11, 999999000);
  load_time(b, 0, 5000, PHC_STEP);
  b.run_core(600);

  // a slew running through the second
  load_time(b, 20, 999998500);
  b.write(REG_PHC_SLEW_RATE, 0x40000000);
  b.write(REG_PHC_SLEW_TOTAL, 900);
  b.write(REG_PHC_CMD, PHC_SLEW);
  b.run_core(1000);
  b.write(REG_PHC_SLEW_RATE, 0x7FFFFFFF);
  b.write(REG_PHC_SLEW_TOTAL, static_cast<uint32_t>(-700));
  b.write(REG_PHC_CMD, PHC_SLEW);
  load_time(b, 21, 999999200);
  b.run_core(1000);

  // another increment, then a load backwards over an announced second
  b.write(REG_PHC_INCR_FRAC, 0x40000000);
  b.write(REG_PHC_INCR_NS, 3);
  load_time(b, 30, 999998000);
  b.run_core(900);
  load_time(b, 30, 999999000);
  b.run_core(900);
  b.write(REG_PHC_INCR_FRAC, 0x8F5C28F6);
  b.write(REG_PHC_INCR_NS, 2);

  // the 48-bit seconds roll over
  load_time(b, 0xFFFFFFFFFFFFull, 999998800);
  b.run_core(800);

  // a width written while running applies from the next pulse on; zero keeps o_pps low
  b.expect_write(REG_PPS_WIDTH, 0, true, "PPS_WIDTH");
  b.expect_write(REG_IRQ_STATUS, IRQ_PPS, true, "IRQ_STATUS clear");
  const size_t quiet = b.phc_cycle() + 2;
  load_time(b, 40, 999998800);
  b.run_core(800);
  expect_status(b, IRQ_PPS, true, "after a second passed with PPS_WIDTH 0");
  const size_t end = b.phc_cycle();

  auto state = q.state;
  b.final_checks.push_back([&b, state, epoch, from, quiet, end, width] {
    const Timeline line = state->timeline(epoch);
    const auto expected = line.pps_cycles(from, state->step_epoch[epoch]);
    check_pulses(b, state->pps, epoch, from, quiet, expected, width, "o_pps", true);
    check_pulses(b, state->pps, epoch, quiet, end, {}, 0, "o_pps with PPS_WIDTH 0", false);
    const Units second8 = static_cast<Units>(1000000000) << 8;
    for (size_t cycle : expected) {
      const Units target = (line.t8(cycle) + second8 / 2) / second8 * second8;
      check_edge_error(b, line, cycle, target, "o_pps");
    }
  });
}
// o_strobe: an armed schedule against the rule of the output edges
struct Arming {
  size_t epoch;
  size_t access;   // access cycle of the ARM write
  Units target8;   // start, 2^-8 ns
  uint32_t period;
  size_t end;      // first cycle in which no pulse may rise after an ARM = 0 write
  bool missed;     // the schedule is expected to end by a missed target
};

void strobe_expected(const QueueState& state, const Arming& arm, std::vector<size_t>* pulses,
                     std::vector<Units>* targets, bool* missed) {
  const Timeline line = state.timeline(arm.epoch);
  const auto& epochs = state.step_epoch[arm.epoch];
  Units target = arm.target8;
  size_t from = arm.access;
  *missed = false;
  while (true) {
    const size_t n = line.reached(target, from);
    if (n + 2 >= std::min(line.cycles(), arm.end)) return;
    if (n == arm.access || epochs[n] != epochs[n - 1]) {
      *missed = true;
      return;
    }
    pulses->push_back(n + 2);
    targets->push_back(target);
    if (arm.period == 0) return;
    target += static_cast<Units>(arm.period) << 8;
    from = n + 1;
  }
}

class Strobe {
 public:
  explicit Strobe(Bench& bench, Queue& queue) : b(bench), state(queue.state) {}

  void arm(uint64_t sec, uint32_t nsec, uint32_t period, bool missed = false) {
    b.expect_write(REG_STROBE_SEC, static_cast<uint32_t>(sec), true, "STROBE_SEC");
    b.expect_write(REG_STROBE_NSEC, nsec, true, "STROBE_NSEC");
    b.expect_write(REG_STROBE_PERIOD, period, true, "STROBE_PERIOD");
    b.expect_write(REG_STROBE_CTRL, 1, true, "STROBE_CTRL arm");
    const Units target = (static_cast<Units>(sec) * 1000000000 + nsec) << 8;
    arms->push_back(Arming{b.epochs().size() - 1, b.phc_cycle() - 1, target, period, ~size_t{0}, missed});
  }

  void disarm() {
    b.expect_write(REG_STROBE_CTRL, 0, true, "STROBE_CTRL disarm");
    arms->back().end = b.phc_cycle();
  }

  // ARM and STROBE_DISARM after a missed target
  void expect_missed(const std::string& what) {
    b.run_core(10);
    b.expect_read(REG_STROBE_CTRL, 0, what + ": STROBE_CTRL");
    expect_status(b, IRQ_STROBE_DISARM, true, what);
    b.expect_write(REG_IRQ_STATUS, IRQ_STROBE_DISARM, true, "IRQ_STATUS clear");
  }

  void check(size_t from, size_t to) {
    auto shared = state;
    auto list = arms;
    Bench& bench = b;
    b.final_checks.push_back([&bench, shared, list, from, to] {
      std::vector<size_t> all;
      size_t epoch = 0;
      for (const Arming& arm : *list) {
        std::vector<size_t> pulses;
        std::vector<Units> targets;
        bool missed = false;
        strobe_expected(*shared, arm, &pulses, &targets, &missed);
        if (missed != arm.missed) {
          bench.fail(std::string("strobe armed in cycle ") + std::to_string(arm.access) +
                     (arm.missed ? ": the test expects a missed target, the rule gives none"
                                 : ": the rule gives a missed target that the test does not expect"));
        }
        const Timeline line = shared->timeline(arm.epoch);
        for (size_t k = 0; k < pulses.size(); ++k) check_edge_error(bench, line, pulses[k], targets[k], "o_strobe");
        all.insert(all.end(), pulses.begin(), pulses.end());
        epoch = arm.epoch;
      }
      std::sort(all.begin(), all.end());
      check_pulses(bench, shared->strobe, epoch, from, to, all, 1, "o_strobe", true);
    });
  }

  Bench& b;
  std::shared_ptr<QueueState> state;
  std::shared_ptr<std::vector<Arming>> arms = std::make_shared<std::vector<Arming>>();
};

void test_event_strobe(Bench& b) {
  Queue q(b);
  Strobe strobe(b, q);
  boot(b);
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
  load_time(b, 50, 0);
  const size_t from = b.phc_cycle();

  // refusals
  b.expect_write(REG_STROBE_NSEC, 1000000000, false, "STROBE_NSEC of 10^9");
  b.expect_write(REG_STROBE_PERIOD, 31, false, "STROBE_PERIOD of 31");
  b.expect_write(REG_STROBE_PERIOD, 1000000001, false, "STROBE_PERIOD above 10^9");
  b.expect_write(REG_STROBE_PERIOD, 32, true, "STROBE_PERIOD of 32");

  // a periodic schedule with a slew under it, ended by ARM = 0
  strobe.arm(50, 3000, 777);
  b.expect_read(REG_STROBE_NSEC, 3000, "STROBE_NSEC before the first pulse");
  b.expect_write(REG_STROBE_SEC, 51, false, "STROBE_SEC write while armed");
  b.expect_write(REG_STROBE_PERIOD, 500, false, "STROBE_PERIOD write while armed");
  b.run_core(2500);
  b.write(REG_PHC_SLEW_RATE, 0x20000000);
  b.write(REG_PHC_SLEW_TOTAL, 400);
  b.write(REG_PHC_CMD, PHC_SLEW);
  b.run_core(2500);
  strobe.disarm();
  b.run_core(400);
  expect_status(b, IRQ_STROBE_DISARM, false, "after ARM = 0");

  // a step over the next target misses it
  load_time(b, 60, 0);
  strobe.arm(60, 2000, 1000, true);
  b.run_core(1500);
  load_time(b, 0, 3000, PHC_STEP);
  strobe.expect_missed("after a step over the target");

  // a load backwards keeps the schedule
  load_time(b, 70, 0);
  strobe.arm(70, 2000, 500);
  b.run_core(1200);
  load_time(b, 70, 500);
  b.run_core(1500);
  strobe.disarm();

  // one shot, and a start already passed at arming
  strobe.arm(70, 10000, 0);
  b.run_core(2500);
  b.expect_read(REG_STROBE_CTRL, 0, "STROBE_CTRL after a one-shot pulse");
  expect_status(b, IRQ_STROBE_DISARM, false, "after a one-shot pulse");
  strobe.arm(70, 1000, 400, true);
  strobe.expect_missed("after arming with a start already passed");
  b.run_core(100);
  strobe.check(from, b.phc_cycle());
}

// event captures of both inputs and both edges, enables, and a step between capture and intake
void test_event_capture(Bench& b) {
  Queue q(b);
  boot(b);
  load_time(b, 3, 999990000);
  const uint32_t controls[] = {0x3, 0x7, 0xB, 0xE, 0x1, 0x0, 0xF};
  uint64_t at = b.now() + 50000;
  for (uint32_t control : controls) {
    q.event_ctrl(control);
    at = std::max(at, b.now() + 20000);
    const int count = std::max(2, TSQ_DEPTH / 4);
    for (int k = 0; k < count; ++k) {
      for (int input = 0; input < 2; ++input) {
        at += std::uniform_int_distribution<uint64_t>(6000, 40000)(b.rng);
        q.event_at(at, input, (k & 1) == 0);
      }
    }
    b.run_until([&] { return b.now() > at + 20000; }, 100000);
    q.drain();
    if (control == 0xB) {
      // a step while entries are taken in
      b.write(REG_PHC_SEC_LO, 0);
      b.write(REG_PHC_NSEC, 100);
      b.write(REG_PHC_CMD, PHC_STEP);
    }
  }
  expect_status(b, IRQ_EVENT, true, "after captures");
  expect_drops(b, q, 0, "event captures");
  if (q.state->pops.empty()) b.fail("no event entry popped");
}

// the event unit's interrupt causes
void test_event_irq(Bench& b) {
  Queue q(b);
  Strobe strobe(b, q);
  boot(b);
  b.expect_write(REG_PPS_WIDTH, 3, true, "PPS_WIDTH");
  const uint32_t nsec = 999999700;
  auto second = [&] {
    b.write(REG_PHC_SEC_LO, 7);
    b.write(REG_PHC_NSEC, nsec);
    b.write(REG_PHC_CMD, PHC_LOAD);
    return b.core_cycle();
  };
  clear_race(b, q, IRQ_PPS, "PPS", second, [&] { b.run_core(900); });

  // a missed strobe start
  b.expect_write(REG_IRQ_ENABLE, IRQ_STROBE_DISARM, true, "IRQ_ENABLE");
  load_time(b, 8, 500000);
  strobe.arm(8, 1000, 0, true);
  strobe.expect_missed("after arming with a start already passed");
  check_irq_line(b, q, "after STROBE_DISARM");

  // an event capture
  b.expect_write(REG_IRQ_ENABLE, IRQ_EVENT, true, "IRQ_ENABLE");
  q.event_ctrl(0x2);
  q.event_at(b.now() + 10000, 1, true);
  b.run_core(40);
  expect_status(b, IRQ_EVENT, true, "after an event capture");
  check_irq_line(b, q, "after EVENT");
  b.expect_write(REG_IRQ_STATUS, IRQ_EVENT, true, "IRQ_STATUS clear");
  check_irq_line(b, q, "after clearing EVENT");
  q.drain();
}

// LOCK_LOST when a locked port's receive reset drops RX_LOCKED
void test_irq_lock_lost(Bench& b) {
  Queue q(b);
  boot(b);
  if (!wait_locked(b)) return;
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
  expect_status(b, IRQ_LOCK_LOST, false, "while locked");
  b.expect_write(REG_IRQ_ENABLE, IRQ_LOCK_LOST, true, "IRQ_ENABLE");
  b.rx_reset(NUM_PORTS - 1, 6);
  b.run_core(200);
  expect_status(b, IRQ_LOCK_LOST, true, "after a receive reset of a locked port");
  check_irq_line(b, q, "after LOCK_LOST");
  b.expect_write(REG_IRQ_STATUS, IRQ_LOCK_LOST | IRQ_COMMIT_DROP, true, "IRQ_STATUS clear");
  check_irq_line(b, q, "after clearing LOCK_LOST");
}

// ----------------------------------------------------------------------------
// UDP/IPv6 trailers at the end of long frames
// ----------------------------------------------------------------------------
constexpr long LINE_OFFSET_MAX = 2047;

struct Counts {
  uint32_t edited = 0, skipped = 0, errored = 0;
};

Counts read_port_counts(Bench& b, int port) {
  Counts counts;
  counts.edited = b.read(counter_reg(port, 0));
  counts.skipped = b.read(counter_reg(port, 1));
  counts.errored = b.read(counter_reg(port, 2));
  return counts;
}

void expect_counts(Bench& b, int port, const Counts& before, const Counts& want, const std::string& what) {
  const Counts after = read_port_counts(b, port);
  const uint32_t edited = after.edited - before.edited;
  const uint32_t skipped = after.skipped - before.skipped;
  const uint32_t errored = after.errored - before.errored;
  if (edited != want.edited || skipped != want.skipped || errored != want.errored) {
    char text[300];
    std::snprintf(text, sizeof(text), "%s: port %d counted %u edited, %u skipped, %u errored; the rules give %u, %u, %u",
                  what.c_str(), port, edited, skipped, errored, want.edited, want.skipped, want.errored);
    b.fail(text);
  }
}

// The trailer is the two bytes before the FCS. It is written when both lie at or below line offset 2047.
bool trailer_in_reach(const Frame& frame, bool lane4) {
  const long last = static_cast<long>(frame.bytes.size()) - 5 + (lane4 ? 4 : 0);
  return last <= LINE_OFFSET_MAX;
}

void test_tsq_udp6_long(Bench& b) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x1234, {ADD, INSERT, ADD, INSERT}, 0xF, 0b0100, 0x321),
             actions(0x2345, {SUB, ADD, SUB, ADD}, 0xF, 0b0001, -0x123));
  if (!wait_locked(b)) return;
  const auto frames = load_frames("udp6_long");

  // every port at once, software popping while the frames stream
  for (bool ingress : {false, true}) {
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      std::vector<Counts> before, want(NUM_PORTS);
      for (int port = 0; port < NUM_PORTS; ++port) {
        before.push_back(read_port_counts(b, port));
        for (const Frame& frame : frames) {
          Send send;
          send.frame = frame;
          send.lane4 = lane4;
          b.send(ingress, port, send);
          (trailer_in_reach(frame, lane4 != 0) ? want[port].edited : want[port].skipped)++;
        }
      }
      size_t popped = 0;
      while (!b.traffic_idle()) {
        popped += q.pop() ? 1 : 0;
        b.run_core(20);
      }
      b.quiesce(200);
      popped += q.drain();
      char what[80];
      std::snprintf(what, sizeof(what), "%s, lane-%d starts", ingress ? "ingress" : "egress", lane4 ? 4 : 0);
      if (popped != frames.size() * NUM_PORTS) {
        b.fail(std::string(what) + ": " + std::to_string(popped) + " queue entries for " +
               std::to_string(frames.size() * NUM_PORTS) + " frames, each edited or skipped with QUEUE set");
      }
      for (int port = 0; port < NUM_PORTS; ++port) expect_counts(b, port, before[port], want[port], what);
    }
  }
  b.read_counters();
  expect_drops(b, q, 0, "long UDP/IPv6 frames");
}

// ----------------------------------------------------------------------------
// Control characters on the bytes of the queue tag
// ----------------------------------------------------------------------------
// The tag takes the data bits of domainNumber and sequenceId whatever their control bits. flagField
// is written by insert and read by the UDP/IPv4 checksum edit, so a control character there cuts as
// any field does, and one on messageType makes the frame no candidate.
constexpr uint8_t TAG_CHARS[] = {0xFE, 0x07};

enum class Outcome { NONE, EDITED, ERRORED };

// PTP header offset; the UDP/IPv6 frames used here carry no tag and no extension header
size_t header_offset(const Frame& frame, const Parsed& parsed) {
  const bool ipv6 = frame.bytes[12] == 0x86 && frame.bytes[13] == 0xDD;
  return ipv6 ? 14 + 40 + 8 : parsed.ptp_off;
}

Outcome tag_outcome(const Parsed& parsed, bool csum_nonzero, bool ingress, int op, int offset) {
  if (offset == 0) return Outcome::NONE;
  if (offset != 6 && offset != 7) return Outcome::EDITED;
  if (!ingress && op == INSERT) return Outcome::ERRORED;
  if (parsed.cls == 2 && csum_nonzero) return Outcome::ERRORED;
  return Outcome::EDITED;
}

// one path, one control character at H + offset of every frame
void tag_case(Bench& b, Queue& q, const std::vector<Frame>& frames, bool ingress, int port,
              const Settings& settings, uint8_t character, int offset) {
  char what[120];
  std::snprintf(what, sizeof(what), "%s%d, control 0x%02x at H+%d", ingress ? "rx" : "tx", port, character, offset);
  const Counts before = read_port_counts(b, port);
  Counts want;
  std::vector<uint32_t> tags;
  for (size_t k = 0; k < frames.size(); ++k) {
    const Frame& frame = frames[k];
    const Parsed parsed = parse_frame(frame.bytes);
    const size_t header = header_offset(frame, parsed);
    if ((frame.bytes[header + 1] & 0xF) != 2) {
      b.fail("frame '" + frame.name + "': no PTP header at byte " + std::to_string(header) + " (testbench)");
    }
    Send send;
    send.frame = frame;
    send.lane4 = static_cast<int>((k + offset) & 1);
    send.inject_offset = static_cast<int>(header) + offset;
    send.inject_char = character;
    b.send(ingress, port, send);

    const int type = frame.bytes[header] & 0xF;
    const bool csum_nonzero =
        parsed.cls == 2 && (frame.bytes[parsed.csum_off] | frame.bytes[parsed.csum_off + 1]) != 0;
    const Outcome outcome = tag_outcome(parsed, csum_nonzero, ingress, settings.actions[type].op, offset);
    if (outcome == Outcome::EDITED) want.edited++;
    if (outcome == Outcome::ERRORED) want.errored++;
    if (outcome != Outcome::EDITED) continue;

    // expected tag: the sent data bytes, with the control character's data in its place
    std::vector<uint8_t> sent = frame.bytes;
    sent[header + offset] = character;
    TsqTag tag;
    tag.port = port;
    tag.ingress = ingress;
    tag.msg_type = type & 3;
    tag.domain = sent[header + 4];
    tag.seq_id = (sent[header + 30] << 8) | sent[header + 31];
    tags.push_back(agr_model::pack_tag(tag));
  }
  b.quiesce(200);

  // entries in sending order, the STEP bit aside
  std::vector<uint32_t> popped;
  Pop entry{};
  while (popped.size() < 64 && q.pop(&entry)) popped.push_back(entry.tag & 0x7FFFFFFF);
  q.drain();
  if (popped != tags) {
    std::string text = std::string(what) + ": queue tags";
    for (uint32_t tag : popped) text += " " + Queue::hex(tag);
    text += ", the rules give";
    for (uint32_t tag : tags) text += " " + Queue::hex(tag);
    b.fail(text);
  }
  expect_counts(b, port, before, want, what);
}

// offset is the tag byte's place from the PTP header H
void test_tsq_tag_control(Bench& b, int offset) {
  Queue q(b);
  boot(b);
  const Settings tx = actions(0x1000, {ADD, INSERT, ADD, INSERT}, 0xF, 0b0100, 0x77);
  const Settings rx = actions(0x2000, {SUB, ADD, SUB, ADD}, 0xF);
  commit_all(b, tx, rx);
  if (!wait_locked(b)) return;

  // L2 frames of every type, UDP/IPv4 with and without a checksum, UDP/IPv6 with a trailer
  std::vector<Frame> frames;
  const auto tsq = load_frames("tsq_events");
  frames.insert(frames.end(), tsq.begin(), tsq.begin() + 4);
  for (const Frame& frame : load_frames("udp_checksums")) {
    if (frame.name.find("_pad_") == std::string::npos) frames.push_back(frame);
  }
  for (const Frame& frame : load_frames("udp6_events")) {
    if (frame.name == "udp6_x2_sync" || frame.name == "udp6_x3_pdelay_resp") frames.push_back(frame);
  }

  for (bool ingress : {false, true}) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (uint8_t character : TAG_CHARS) tag_case(b, q, frames, ingress, port, ingress ? rx : tx, character, offset);
    }
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Increment bounds
// ----------------------------------------------------------------------------
// CAPTURE and the shadow reads, which the bench checks against the time-of-day model
void capture_time(Bench& b) {
  b.expect_write(REG_PHC_CMD, PHC_CAPTURE, true, "PHC_CMD capture");
  for (uint32_t reg : {REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_RES_HI, REG_PHC_RES_LO}) b.read(reg);
}

// Event edges around the next whole second: input 0 captured rising and input 1 falling, each input
// changing every 5.4 ns, the burst centred on the second and shifted by phase.
void events_across_second(Bench& b, Queue& q, uint64_t seconds, double incr_ns, int phase) {
  load_time(b, seconds, 1000000000 - static_cast<uint32_t>(150 * incr_ns));
  const Tod now = b.epochs().back().tod.back();
  const double cycles = (1e9 - now.nsec - now.frac / 4294967296.0) / incr_ns;
  const uint64_t boundary = b.now() + static_cast<uint64_t>(cycles * CORE_PERIOD_FS / 1000);
  uint64_t at = boundary - 65000 + 640 * static_cast<uint64_t>(phase);
  for (int k = 0; k < 24; ++k) {
    q.event_at(at, 0, (k & 1) == 0);
    q.event_at(at + 2700, 1, (k & 1) != 0);
    at += 5400;
  }
  b.run_until([&] { return b.now() > at + 20000; }, 100000);
  q.drain();
}

// 1PPS and its edge bound in cycles from to end of the one core epoch of the test
void check_pps_run(Bench& b, Queue& q, size_t epoch, size_t from, size_t end, uint32_t width) {
  auto state = q.state;
  b.final_checks.push_back([&b, state, epoch, from, end, width] {
    const Timeline line = state->timeline(epoch);
    const auto expected = line.pps_cycles(from, state->step_epoch[epoch]);
    check_pulses(b, state->pps, epoch, from, end, expected, width, "o_pps", true);
    const Units second8 = static_cast<Units>(1000000000) << 8;
    for (size_t cycle : expected) {
      const Units target = (line.t8(cycle) + second8 / 2) / second8 * second8;
      check_edge_error(b, line, cycle, target, "o_pps");
    }
    size_t events = 0;
    for (const Pop& pop : state->pops) events += (pop.tag >> 30) & 1;
    std::printf("event entries popped: %zu\n", events);
    if (events == 0) b.fail("no event entry popped");
  });
}

// A PHC_INCR_NS write with NS = 0 is refused and the increment stays at the reset value
void test_event_increment_zero(Bench& b) {
  Queue q(b);
  boot(b);
  commit_all(b, actions(0x1000, {ADD, INSERT, ADD, INSERT}, 0xF), actions(0, {PASS, PASS, PASS, PASS}, 0));
  const auto frames = load_frames("tsq_events");
  const size_t epoch = b.epochs().size() - 1;
  b.expect_write(REG_PPS_WIDTH, 3, true, "PPS_WIDTH");
  q.event_ctrl(0xB);
  const size_t from = b.phc_cycle() + 2;

  b.expect_write(REG_PHC_INCR_FRAC, 0x12345678, true, "PHC_INCR_FRAC");
  b.expect_write(REG_PHC_INCR_NS, 0, false, "PHC_INCR_NS with NS = 0");
  b.expect_write(REG_PHC_INCR_NS, 4, false, "PHC_INCR_NS of 4, NS = 0");
  b.expect_read(REG_PHC_INCR_NS, 2, "PHC_INCR_NS after refused writes");
  b.expect_read(REG_PHC_INCR_FRAC, 0x12345678, "PHC_INCR_FRAC, staged");
  capture_time(b);
  b.run_core(1000);
  capture_time(b);
  for (int port = 0; port < NUM_PORTS; ++port) send_frames(b, false, port, frames, 4, port);
  b.quiesce(200);
  q.drain();
  events_across_second(b, q, 10, 2.56, 0);
  capture_time(b);
  expect_drops(b, q, 0, "refused increment");
  check_pps_run(b, q, epoch, from, b.phc_cycle(), 3);
}

// the time outputs at both ends of the accepted increment, 1 ns and 4 ns less 2^-32 ns
void test_event_increment_range(Bench& b) {
  Queue q(b);
  Strobe strobe(b, q);
  boot(b);
  commit_all(b, actions(0x1000, {ADD, INSERT, ADD, INSERT}, 0xF), actions(0, {PASS, PASS, PASS, PASS}, 0));
  const auto frames = load_frames("tsq_events");
  const size_t epoch = b.epochs().size() - 1;
  const uint32_t width = 3;
  b.expect_write(REG_PPS_WIDTH, width, true, "PPS_WIDTH");
  q.event_ctrl(0xB);
  const size_t from = b.phc_cycle() + 2;

  const std::pair<uint32_t, uint32_t> increments[] = {{1, 0}, {3, 0xFFFFFFFF}};
  uint64_t seconds = 10;
  for (const auto& increment : increments) {
    const double incr_ns = increment.first + increment.second / 4294967296.0;
    const std::string what = "increment " + std::to_string(incr_ns) + " ns";
    b.expect_write(REG_PHC_INCR_FRAC, increment.second, true, what + ": PHC_INCR_FRAC");
    b.expect_write(REG_PHC_INCR_NS, increment.first, true, what + ": PHC_INCR_NS");
    b.expect_read(REG_PHC_INCR_NS, increment.first, what + ": PHC_INCR_NS");
    capture_time(b);

    // time-of-day operands and egress entries
    for (int port = 0; port < NUM_PORTS; ++port) send_frames(b, false, port, frames, 4, port + 1);
    b.quiesce(200);
    q.drain();

    // captures and 1PPS across whole seconds
    for (int phase = 0; phase < 4; ++phase) events_across_second(b, q, seconds++, incr_ns, phase);

    // the shortest strobe period, then a strobe across a second
    load_time(b, seconds, 0);
    strobe.arm(seconds, 400, 32);
    b.run_core(1500);
    strobe.disarm();
    seconds++;
    load_time(b, seconds, 999999000);
    strobe.arm(seconds, 999999500, 250);
    b.run_core(2000);
    strobe.disarm();
    seconds++;
    capture_time(b);
  }
  expect_drops(b, q, 0, "increment bounds");
  const size_t end = b.phc_cycle();
  strobe.check(from, end);
  check_pps_run(b, q, epoch, from, end, width);
}

// ----------------------------------------------------------------------------
// Registration
// ----------------------------------------------------------------------------
const RegisterTest tests[] = {
    {"tsq_egress_line_rate", test_tsq_egress_line_rate},
    {"tsq_line_rate", test_tsq_line_rate},
    {"tsq_udp6_skipped", test_tsq_udp6_skipped},
    {"tsq_pop_race", test_tsq_pop_race},
    {"tsq_irq", test_tsq_irq},
    {"tsq_counters", test_tsq_counters},
    {"tsq_reset_core", test_tsq_reset_core},
    {"tsq_reset_rx0", [](Bench& b) { test_tsq_reset_rx(b, 0); }},
    {"tsq_reset_rx1", [](Bench& b) { test_tsq_reset_rx(b, 1 % NUM_PORTS); }},
    {"tsq_reset_rx2", [](Bench& b) { test_tsq_reset_rx(b, 2 % NUM_PORTS); }},
    {"tsq_reset_rx3", [](Bench& b) { test_tsq_reset_rx(b, 3 % NUM_PORTS); }},
    {"event_pps", test_event_pps},
    {"event_strobe", test_event_strobe},
    {"event_capture", test_event_capture},
    {"event_irq", test_event_irq},
    {"irq_lock_lost", test_irq_lock_lost},
    {"tsq_udp6_long", test_tsq_udp6_long},
    {"tsq_tag_type", [](Bench& b) { test_tsq_tag_control(b, 0); }},
    {"tsq_tag_domain", [](Bench& b) { test_tsq_tag_control(b, 4); }},
    {"tsq_tag_flags6", [](Bench& b) { test_tsq_tag_control(b, 6); }},
    {"tsq_tag_flags7", [](Bench& b) { test_tsq_tag_control(b, 7); }},
    {"tsq_tag_seq30", [](Bench& b) { test_tsq_tag_control(b, 30); }},
    {"tsq_tag_seq31", [](Bench& b) { test_tsq_tag_control(b, 31); }},
    {"event_increment_zero", test_event_increment_zero},
    {"event_increment_range", test_event_increment_range},
    {"tsq_depth8", [](Bench& b) { depth_test(b, 8); }},
    {"tsq_depth64", [](Bench& b) { depth_test(b, 64); }},
};

}  // namespace
