// ============================================================================
// tests_counters.cpp: counter reads in traffic against the latency bounds
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"

using namespace bench;

namespace {


// ----------------------------------------------------------------------------
// Bounds
// ----------------------------------------------------------------------------
// Core cycles from an event to the access cycle of a read that must show it, with counter reads in
// between and without, and the crossing of an ingress event into the core.
constexpr int64_t BUSY_CYCLES = 6 * NUM_PORTS + 1;
constexpr int64_t IDLE_CYCLES = 3 * NUM_PORTS + 1;
constexpr int64_t CROSS_CYCLES = 5;

const char* const KIND_NAMES[3] = {"CNT_EDITED", "CNT_SKIPPED", "CNT_ERRORED"};

// core cycle ended by the core edge at fs, and the first core edge after fs
int64_t edge_at(uint64_t fs) { return static_cast<int64_t>(fs / CORE_PERIOD_FS); }
int64_t edge_after(uint64_t fs) { return static_cast<int64_t>(fs / CORE_PERIOD_FS) + 1; }

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
struct CounterValue {
  int64_t cycle;  // access cycle, numbered by the core edge that ends it
  int port;
  int kind;
  uint32_t value;
  bool run;       // part of a back-to-back run
};

// Core cycles in which a frame's event can stand as an egress pulse, for an ingress event after its
// crossing. The latest is the cycle in which the frame's last word leaves the path, plus the crossing.
struct Window {
  int64_t first = 0;
  int64_t last = -1;  // -1: the frame never left the path
  const CountRecord* record = nullptr;
};

Window window_of(const CountRecord& record) {
  const uint64_t earliest = record.kind == 2 ? record.start_fs : record.end_fs;
  Window window;
  window.record = &record;
  if (record.ingress) {
    window.first = edge_after(earliest);
    if (record.out_fs) window.last = edge_after(record.out_fs) + CROSS_CYCLES - 1;
  } else {
    window.first = edge_at(earliest) + 1;
    if (record.out_fs) window.last = edge_at(record.out_fs);
  }
  return window;
}

struct LatencyState {
  std::vector<CounterValue> values;
  std::vector<int64_t> read_cycles;  // every counter read, in order
  size_t runs = 0;

  void add(uint32_t addr, uint32_t value, bool err, uint64_t done_fs, bool run, Bench& b) {
    const uint32_t offset = addr - REG_CNT_BASE;
    const int port = static_cast<int>(offset / 16), kind = static_cast<int>(offset % 16 / 4);
    if (err) b.fail(std::string(KIND_NAMES[kind]) + "(" + std::to_string(port) + ") in traffic gave PSLVERR");
    values.push_back(CounterValue{edge_at(done_fs), port, kind, value, run});
    read_cycles.push_back(edge_at(done_fs));
  }

  bool read_between(int64_t from, int64_t to) const {
    const auto found = std::lower_bound(read_cycles.begin(), read_cycles.end(), from);
    return found != read_cycles.end() && *found <= to;
  }

  // the event must show whatever cycle of its window it took
  bool required(const Window& window, int64_t access) const {
    if (window.last < 0 || access - window.last < IDLE_CYCLES) return false;
    if (access - window.last >= BUSY_CYCLES) return true;
    for (int64_t pulse = window.first; pulse <= window.last; ++pulse) {
      const int64_t age = access - pulse;
      if (age >= BUSY_CYCLES) continue;
      if (age >= IDLE_CYCLES && !read_between(pulse, access - 1)) continue;
      return false;
    }
    return true;
  }

  void check(Bench& b) const;
};

void LatencyState::check(Bench& b) const {
  // windows of each counter
  std::vector<Window> windows[NUM_PORTS][3];
  size_t mix[2][3] = {{0, 0, 0}, {0, 0, 0}};
  for (const CountRecord& record : b.count_records) {
    windows[record.port][record.kind].push_back(window_of(record));
    mix[record.ingress ? 1 : 0][record.kind]++;
  }
  for (int ingress = 0; ingress < 2; ++ingress) {
    for (int kind = 0; kind < 3; ++kind) {
      if (mix[ingress][kind] == 0) {
        b.fail(std::string("no ") + (ingress ? "ingress" : "egress") + " frame counted in " +
               KIND_NAMES[kind]);
      }
    }
  }

  size_t reported = 0, open = 0, close = 0, idle = 0;
  int64_t needed = 0;  // smallest age that the counts alone allow
  for (const CounterValue& read : values) {
    size_t low = 0, high = 0;
    const Window* newest = nullptr;
    std::vector<int64_t> ages;
    for (const Window& window : windows[read.port][read.kind]) {
      if (window.first > read.cycle) continue;
      high++;
      if (window.last >= 0 && window.last <= read.cycle) ages.push_back(read.cycle - window.last);
      if (!required(window, read.cycle)) continue;
      low++;
      if (!newest || window.last > newest->last) newest = &window;
    }
    if (low < high) open++;
    if (newest && read.cycle - newest->last < BUSY_CYCLES + 4) close++;
    if (newest && read.cycle - newest->last < BUSY_CYCLES) idle++;

    // the age below which this read leaves events out
    std::sort(ages.begin(), ages.end(), std::greater<int64_t>());
    if (ages.size() > read.value) needed = std::max(needed, ages[read.value] + 1);

    if (read.value >= low && read.value <= high) continue;
    if (++reported > 20) continue;
    std::string text = std::string(KIND_NAMES[read.kind]) + "(" + std::to_string(read.port) +
                       ") read in core cycle " + std::to_string(read.cycle) +
                       (read.run ? " (back-to-back run)" : "") + ": " + std::to_string(read.value) +
                       ", the model's frames give " + std::to_string(low) + " to " + std::to_string(high);
    if (newest) {
      text += ", the newest that must show is " + std::string(newest->record->ingress ? "ingress" : "egress") +
              " frame '" + newest->record->name + "' with its event in core cycles " +
              std::to_string(newest->first) + " to " + std::to_string(newest->last);
    }
    b.fail(text);
  }

  size_t runs_values = 0;
  for (const CounterValue& read : values) runs_values += read.run ? 1 : 0;
  std::printf("counter_latency: %zu reads (%zu in %zu back-to-back runs), %zu frames counted, "
              "%zu reads with an event in flight, %zu with a required event within 4 cycles of the bound, "
              "%zu of them by the bound without reads\n",
              values.size(), runs_values, runs, b.count_records.size(), open, close, idle);
  std::printf("counter_latency: by their counts alone the reads would also meet a bound of %lld cycles after "
              "the latest cycle of each event window (bound %lld with reads in between)\n",
              static_cast<long long>(needed), static_cast<long long>(BUSY_CYCLES));
  if (values.size() < 500 || runs_values < 250) b.fail("counter_latency: too few counter reads in traffic");
  if (open == 0 || close == 0 || idle == 0) b.fail("counter_latency: no read came near a bound");
}

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
Settings port_settings(uint32_t latency, int32_t asym, std::initializer_list<int> ops, uint32_t queue_bits,
                       uint32_t asym_bits) {
  Settings settings = make_settings(latency, asym, PASS);
  int type = 0;
  for (int op : ops) {
    settings.actions[type] =
        agr_model::Action{((queue_bits >> type) & 1) != 0, op, ((asym_bits >> type) & 1) != 0};
    type++;
  }
  return settings;
}

void send_mix(Bench& b, const std::vector<Frame>& frames, int count) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int ingress = 0; ingress < 2; ++ingress) {
      for (int k = 0; k < count; ++k) {
        Send send;
        send.frame = frames[b.rng() % frames.size()];
        // an error character or an early terminate, mostly cutting a field
        if (b.rng() % 6 == 0) {
          const size_t size = send.frame.bytes.size();
          send.inject_offset = static_cast<int>(14 + b.rng() % (size - 14));
          send.inject_char = (b.rng() % 3 == 0) ? 0xFD : 0xFE;
        }
        b.send(ingress != 0, port, send);
      }
    }
  }
}

uint32_t random_counter(Bench& b) {
  return counter_reg(static_cast<int>(b.rng() % NUM_PORTS), static_cast<int>(b.rng() % 3));
}

// Reads while the frames flow: sweeps and random runs without an idle cycle, single reads with gaps
// that let the three-cycle bound apply, and plain gaps.
void read_in_traffic(Bench& b, LatencyState& state) {
  for (int step = 0; step < 100000 && !b.traffic_idle(); ++step) {
    std::vector<uint32_t> run;
    switch (b.rng() % 5) {
      case 0:
        for (int port = 0; port < NUM_PORTS; ++port) {
          for (int kind = 0; kind < 3; ++kind) run.push_back(counter_reg(port, kind));
        }
        break;
      case 1:
        for (int k = 0, length = 2 + static_cast<int>(b.rng() % 40); k < length; ++k) {
          run.push_back(random_counter(b));
        }
        break;
      case 2:
      case 3:
        for (int k = 0, length = 1 + static_cast<int>(b.rng() % 6); k < length; ++k) {
          bool err = false;
          const uint32_t addr = random_counter(b);
          const uint32_t value = b.read(addr, &err);
          state.add(addr, value, err, b.now_fs(), false, b);
          b.run_core(static_cast<uint64_t>(IDLE_CYCLES + b.rng() % BUSY_CYCLES));
        }
        break;
      default:
        b.run_core(b.rng() % static_cast<uint64_t>(BUSY_CYCLES));
        break;
    }
    if (run.empty()) continue;
    state.runs++;
    for (const ApbRead& read : b.read_run(run)) {
      state.add(read.addr, read.value, read.err, read.done_fs, true, b);
    }
  }
}

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// Edited, skipped and errored frames on every path while counters are read. Every read must hold
// each event whose latest cycle lies beyond the bound and no event that cannot have happened yet.
// The ingress actions need no time, so the counts do not depend on the followers.
void test_counter_latency(Bench& b) {
  auto state = std::make_shared<LatencyState>();
  b.run_core(24);
  b.expect_read(REG_ID, ID_VALUE, "ID after reset");
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.set_rx_ppm(port, (port % 2 ? -1.0 : 1.0) * (100.0 - 29.0 * (port % 4)));
  }

  // egress: Sync insert, Delay_Req queue only, Pdelay_Req add with asymmetry, Pdelay_Resp add
  // ingress: Sync and Pdelay_Req asymmetry only, Delay_Req and Pdelay_Resp insert (decoded as pass)
  const Settings tx = port_settings(0x2345, 0x321, {INSERT, PASS, ADD, ADD}, 0b0010, 0b0100);
  const Settings rx = port_settings(0x1111, 0x321, {PASS, INSERT, PASS, INSERT}, 0, 0b0101);
  for (int port = 0; port < NUM_PORTS; ++port) {
    Settings port_tx = tx, port_rx = rx;
    port_tx.latency += 0x111 * port;
    port_rx.latency += 0x333 * port;
    b.commit(port, port_tx, port_rx);
  }

  std::vector<Frame> frames;
  for (const char* set :
       {"l2_events", "udp4_events", "udp4_origin", "runts", "line_rate", "tsq_udp6", "general"}) {
    for (const Frame& frame : load_frames(set)) frames.push_back(frame);
  }

  // line rate, then gaps and ordered sets, then line rate from lane 0 only
  for (int phase = 0; phase < 3; ++phase) {
    TrafficPlan plan;
    plan.lane = phase == 2 ? Lane::ZERO : Lane::RANDOM;
    plan.random_gap = phase == 1 ? 24 : 0;
    plan.ordered_set_rate = phase == 1 ? 0.2 : 0.0;
    for (int port = 0; port < NUM_PORTS; ++port) {
      b.path(false, port).plan = plan;
      b.path(true, port).plan = plan;
    }
    send_mix(b, frames, 300);
    read_in_traffic(b, *state);
  }

  // settled values, which must hold every frame
  b.quiesce();
  std::vector<uint32_t> all;
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int kind = 0; kind < 3; ++kind) all.push_back(counter_reg(port, kind));
  }
  state->runs++;
  for (const ApbRead& read : b.read_run(all)) {
    state->add(read.addr, read.value, read.err, read.done_fs, true, b);
  }
  b.read_counters();

  b.final_checks.push_back([state, &b] { state->check(b); });
}

const RegisterTest tests[] = {
    {"counter_latency", test_counter_latency},
};

}  // namespace
