// ============================================================================
// tests_time.cpp: ingress time, residence and follower lock tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "placement.h"

using namespace bench;

namespace {

constexpr double UNITS_PER_NS = 65536.0;
constexpr double MEAN_LIMIT_NS = 0.5;
constexpr double MEAN_FROM_PPM = 20.0;
constexpr uint64_t TRAFFIC_FS = 200 * US_FS;

// RX_LOCKED is a core level behind a synchronizer, read through APB
constexpr uint64_t STATUS_MARGIN_FS = 64 * CORE_PERIOD_FS;

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
uint32_t all_ports() { return (1u << NUM_PORTS) - 1; }

double us(uint64_t time_fs) { return static_cast<double>(time_fs) / US_FS; }

double to_ns_units(long double units) { return static_cast<double>(units) / UNITS_PER_NS; }

std::vector<Frame> load_sets(std::initializer_list<const char*> sets) {
  std::vector<Frame> all;
  for (const char* set : sets) {
    const auto frames = load_frames(set);
    all.insert(all.end(), frames.begin(), frames.end());
  }
  return all;
}

Settings rx_settings(uint32_t latency, int32_t asym, std::initializer_list<int> ops, uint32_t asym_bits) {
  Settings settings = make_settings(latency, asym, PASS);
  int type = 0;
  for (int op : ops) {
    settings.actions[type].op = op;
    settings.actions[type].asym = (asym_bits >> type) & 1;
    type++;
  }
  return settings;
}

// per port, so that a finding names its port by its latency and asymmetry
void commit_port(Bench& b, int port, const Settings& tx, const Settings& rx) {
  Settings port_tx = tx, port_rx = rx;
  port_tx.latency += 0x2100 * port;
  port_rx.latency += 0x1700 * port;
  const int32_t asym = (port % 2 ? -1 : 1) * (0x1357 + 0x999 * port);
  port_tx.asym = asym;
  port_rx.asym = asym;
  b.commit(port, port_tx, port_rx);
}

void commit_ports(Bench& b, const Settings& tx, const Settings& rx) {
  for (int port = 0; port < NUM_PORTS; ++port) commit_port(b, port, tx, rx);
}

void traffic(Bench& b, bool ingress, int port, const std::vector<Frame>& frames, size_t count) {
  for (size_t k = 0; k < count; ++k) {
    Send send;
    send.frame = frames[b.rng() % frames.size()];
    b.send(ingress, port, send);
  }
}

void set_lanes(Bench& b, Lane lane, int random_gap = 0) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (bool ingress : {false, true}) {
      b.path(ingress, port).plan.lane = lane;
      b.path(ingress, port).plan.random_gap = random_gap;
    }
  }
}

// Polls RX_LOCKED of the given ports against the specification's bounds: no lock before SETTLE and
// TF_LOCK_COUNT + 1 receive cycles after the last reset, and lock within 20 us. Returns the poll time of
// each lock.
std::vector<uint64_t> await_lock(Bench& b, uint32_t ports, const std::string& what) {
  std::vector<uint64_t> locked(NUM_PORTS, 0);
  uint32_t waiting = ports;
  uint64_t latest_end = 0;
  for (int port = 0; port < NUM_PORTS; ++port) {
    if ((ports >> port) & 1) latest_end = std::max(latest_end, b.last_reset_end_fs(port, b.now_fs()));
  }
  // a receive clock 100 ppm fast makes TF_LOCK_COUNT cycles that much shorter
  const uint64_t earliest =
      static_cast<uint64_t>((SETTLE_CYCLES + b.lock_count + 1) * (CORE_PERIOD_FS * (1.0 - 100e-6)));
  while (waiting != 0) {
    const uint32_t status = b.read(REG_PORT_STATUS);
    const uint64_t time = b.now_fs();
    for (int port = 0; port < NUM_PORTS; ++port) {
      if (!((waiting >> port) & 1) || !((status >> (8 + port)) & 1)) continue;
      waiting &= ~(1u << port);
      locked[port] = time;
      const uint64_t end = b.last_reset_end_fs(port, time);
      std::printf("%s: port %d RX_LOCKED read 1 at %.3f us, %.3f us after its last reset\n", what.c_str(), port,
                  us(time), us(time - end));
      if (time < end + earliest) {
        char text[240];
        std::snprintf(text, sizeof(text),
                      "%s: RX_LOCKED[%d] set %.3f us after the last reset, before TF_LOCK_COUNT (%u) "
                      "receive cycles and SETTLE",
                      what.c_str(), port, us(time - end), b.lock_count);
        b.fail(text);
      }
    }
    if (waiting != 0 && time > latest_end + LOCK_TIME_FS + STATUS_MARGIN_FS) {
      char text[240];
      std::snprintf(text, sizeof(text), "%s: PORT_STATUS 0x%08x %.3f us after the last reset, RX_LOCKED "
                    "of ports 0x%x not set within 20 us", what.c_str(), status, us(time - latest_end), waiting);
      b.fail(text);
      break;
    }
    b.run_core(4);
  }
  return locked;
}

// receive offsets by port, repeated past the list, then the commits and the first lock
std::vector<uint64_t> start_locked(Bench& b, const std::vector<double>& ppm, const Settings& tx,
                                   const Settings& rx) {
  for (int port = 0; port < NUM_PORTS; ++port) b.set_rx_ppm(port, ppm[port % ppm.size()]);
  b.run_core(24);
  commit_ports(b, tx, rx);
  return await_lock(b, all_ports(), "lock");
}

void expect_locked(Bench& b, uint32_t ports, const std::string& what) {
  const uint32_t status = b.read(REG_PORT_STATUS);
  if (((status >> 8) & ports) != ports) {
    char text[200];
    std::snprintf(text, sizeof(text), "%s: PORT_STATUS 0x%08x, expected RX_LOCKED of ports 0x%x", what.c_str(),
                  status, ports);
    b.fail(text);
  }
}

bool measured(const TimeRecord& record) {
  return record.ingress && record.valid && record.written && (record.op == SUB || record.op == ADD) &&
         record.has_ideal && record.steady;
}

// ----------------------------------------------------------------------------
// Accuracy
// ----------------------------------------------------------------------------
struct Offsets {
  std::vector<double> ppm;
  double wander_ppm;   // amplitude of a sinusoidal frequency wander
  double wander_us;    // its period
};

void accuracy(Bench& b, const Offsets& offsets) {
  b.random_hints = offsets.wander_ppm != 0;
  const std::vector<uint64_t> locked =
      start_locked(b, offsets.ppm, make_settings(0, 0, PASS), rx_settings(0x12345, 0, {SUB, ADD, SUB, ADD}, 0b1100));

  // 64-byte frames at random gaps, some longer frames, random start lanes
  const auto dense = load_sets({"line_rate"});
  const auto mixed = load_sets({"l2_events", "udp4_events", "vlan_events"});
  set_lanes(b, Lane::RANDOM, 24);
  const uint64_t begin = b.now_fs();
  while (b.now_fs() < begin + TRAFFIC_FS + 2 * US_FS) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      PathState& state = b.path(true, port);
      if (state.queue.size() < 8) {
        traffic(b, true, port, dense, 8);
        traffic(b, true, port, mixed, 1);
      }
      if (offsets.wander_ppm != 0) {
        const double phase = 2 * M_PI * us(b.now_fs()) / offsets.wander_us + port;
        const double ppm = offsets.ppm[port % offsets.ppm.size()] + offsets.wander_ppm * std::sin(phase);
        b.retune_rx(port, std::max(-100.0, std::min(100.0, ppm)));
      }
    }
    b.run_core(100);
  }
  for (int port = 0; port < NUM_PORTS; ++port) b.path(true, port).queue.clear();
  b.quiesce();
  expect_locked(b, all_ports(), "after the traffic");
  b.read_counters();

  b.final_checks.push_back([&b, offsets, locked] {
    for (int port = 0; port < NUM_PORTS; ++port) {
      size_t count = 0;
      double worst = 0, sum = 0, sum_abs = 0, sum_square = 0;
      uint64_t first = ~0ull, last = 0;
      for (const TimeRecord& record : b.time_records) {
        if (record.port != port || !measured(record) || record.time_fs < locked[port]) continue;
        const double error = static_cast<double>(record.error) / UNITS_PER_NS;
        count++;
        worst = std::max(worst, std::fabs(error));
        sum += error;
        sum_abs += std::fabs(error);
        sum_square += error * error;
        first = std::min(first, record.time_fs);
        last = std::max(last, record.time_fs);
      }
      const double ppm = offsets.ppm[port % offsets.ppm.size()];
      if (count == 0) {
        b.fail("port " + std::to_string(port) + ": no ingress operand measured");
        continue;
      }
      const double mean = sum / count;
      std::printf("accuracy: port %d at %+6.1f ppm%s: %zu operands over %.1f us, worst %.3f ns, mean %+.3f ns, "
                  "mean magnitude %.3f ns, rms %.3f ns\n",
                  port, ppm, offsets.wander_ppm != 0 ? " with wander" : "", count, us(last - first), worst, mean,
                  sum_abs / count, std::sqrt(sum_square / count));
      char text[240];
      if (last - first < TRAFFIC_FS) {
        std::snprintf(text, sizeof(text), "port %d: operands measured over %.1f us only, expected 200 us", port,
                      us(last - first));
        b.fail(text);
      }
      if (std::fabs(ppm) >= MEAN_FROM_PPM && std::fabs(mean) >= MEAN_LIMIT_NS) {
        std::snprintf(text, sizeof(text), "port %d at %+.1f ppm: mean operand error %+.3f ns over 200 us, "
                      "expected under 0.5 ns", port, ppm, mean);
        b.fail(text);
      }
    }
  });
}

void test_accuracy_a(Bench& b) { accuracy(b, Offsets{{-100, -20, 0, 20}, 0, 0}); }

void test_accuracy_b(Bench& b) { accuracy(b, Offsets{{100, -50, 50, 7}, 0, 0}); }

void test_accuracy_wander(Bench& b) { accuracy(b, Offsets{{-97, 97, -30, 30}, 3, 60}); }

// ----------------------------------------------------------------------------
// Residence across a switch fabric
// ----------------------------------------------------------------------------
// Every frame that leaves port p's ingress without an error character enters port p + 1's egress after a
// random fabric delay.
struct Fabric {
  struct Held {
    uint64_t release_fs;
    int port;
    Frame frame;
  };
  std::vector<size_t> cursor = std::vector<size_t>(NUM_PORTS, 0);
  std::vector<size_t> segment = std::vector<size_t>(NUM_PORTS, 0);
  std::vector<Held> held;
  size_t forwarded = 0, dropped = 0;

  void collect(Bench& b, int port, uint64_t delay_fs) {
    const PathState& state = b.path(true, port);
    if (state.segments.empty()) return;
    if (segment[port] != state.segments.size() - 1) {
      segment[port] = state.segments.size() - 1;
      cursor[port] = 0;
    }
    const Segment& seg = state.segments.back();

    // whole frames from a start to its terminate
    size_t index = cursor[port];
    while (index < seg.out.size()) {
      const Word& word = seg.out[index];
      const bool lane0 = (word.ctrl & 0x01) && (word.data & 0xFF) == 0xFB;
      const bool lane4 = (word.ctrl & 0x10) && ((word.data >> 32) & 0xFF) == 0xFB;
      if (!lane0 && !lane4) {
        index++;
        continue;
      }
      const size_t start_word = index;
      std::vector<uint8_t> bytes;
      bool error = false, ended = false;
      int skip = lane4 ? 4 + 8 : 8;  // start and preamble lanes
      size_t k = index;
      for (; k < seg.out.size() && !ended; ++k) {
        for (int lane = 0; lane < 8 && !ended; ++lane) {
          if (skip > 0) {
            skip--;
            continue;
          }
          const uint8_t value = static_cast<uint8_t>(seg.out[k].data >> (8 * lane));
          const bool control = (seg.out[k].ctrl >> lane) & 1;
          if (control && value == 0xFD) {
            ended = true;
          } else {
            error = error || control;
            bytes.push_back(value);
          }
        }
      }
      if (!ended) break;
      index = k;

      // the frame's name from its ingress start
      std::string name = "?";
      for (const StartInfo& start : seg.starts) {
        if (start.index + LATENCY == start_word) name = start.name;
      }
      if (error) {
        dropped++;
        continue;
      }
      held.push_back(Held{seg.time_fs[k - 1] + delay_fs, (port + 1) % NUM_PORTS, Frame{name, bytes}});
    }
    cursor[port] = index;
  }

  void release(Bench& b) {
    std::vector<Held> later;
    for (Held& entry : held) {
      if (entry.release_fs > b.now_fs()) {
        later.push_back(entry);
        continue;
      }
      Send send;
      send.frame = entry.frame;
      b.send(false, entry.port, send);
      forwarded++;
    }
    held.swap(later);
  }
};

void test_residence(Bench& b) {
  b.random_hints = true;
  // ASYM on ingress for types 0 and 2, on egress for types 0 and 1
  start_locked(b, {-80, 60, 15, -35, 95, -95, 0, 40}, rx_settings(0x4567, 0, {ADD, ADD, ADD, ADD}, 0b0011),
               rx_settings(0x2345, 0, {SUB, SUB, SUB, SUB}, 0b0101));

  auto frames = load_sets({"l2_events", "udp4_events", "udp6_events", "vlan_events"});
  int number = 0;
  for (Frame& frame : frames) frame.name += "#" + std::to_string(number++);
  set_lanes(b, Lane::RANDOM, 16);
  for (int port = 0; port < NUM_PORTS; ++port) {
    std::vector<Frame> order = frames;
    std::shuffle(order.begin(), order.end(), b.rng);
    for (const Frame& frame : order) {
      Send send;
      send.frame = frame;
      send.frame.name += "p" + std::to_string(port);
      send.extra_gap = static_cast<int>(b.rng() % 400);
      b.send(true, port, send);
    }
  }

  // fabric delays from 0 to 4 us, and one in eight up to 30 us
  Fabric fabric;
  const uint64_t begin = b.now_fs();
  while (!b.traffic_idle() || !fabric.held.empty() || b.now_fs() < begin + 2 * US_FS) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      const uint64_t spread = (b.rng() % 8 == 0) ? 30 * US_FS : 4 * US_FS;
      fabric.collect(b, port, (static_cast<uint64_t>(b.rng()) << 20) % spread);
    }
    fabric.release(b);
    b.run_core(8);
    if (b.now_fs() > begin + 400 * US_FS) {
      b.fail("residence: traffic did not drain within 400 us");
      break;
    }
  }
  b.quiesce();
  expect_locked(b, all_ports(), "after the traffic");
  b.read_counters();
  std::printf("residence: %zu frames through the fabric, %zu left ingress with an error character\n",
              fabric.forwarded, fabric.dropped);

  b.final_checks.push_back([&b] {
    std::map<std::string, const TimeRecord*> ingress;
    for (const TimeRecord& record : b.time_records) {
      if (record.ingress) ingress[record.name] = &record;
    }
    size_t checked = 0, exact_failures = 0, true_failures = 0;
    std::map<std::string, size_t> classes;
    double worst = 0, shortest = 1e30, longest = 0;
    for (const TimeRecord& out : b.time_records) {
      if (out.ingress || out.name.find('#') == std::string::npos) continue;
      const auto found = ingress.find(out.name);
      if (found == ingress.end()) {
        b.fail("residence: egress frame '" + out.name + "' has no ingress record");
        continue;
      }
      const TimeRecord& in = *found->second;
      if (!in.valid || !in.written || !out.written || in.op != SUB || out.op != ADD || !in.has_ideal) {
        b.fail("residence: frame '" + out.name + "' was not subtracted on ingress and added on egress");
        continue;
      }
      if (out.field_in != in.field_out) {
        b.fail("residence: frame '" + out.name + "' changed in the fabric (testbench fault)");
        continue;
      }
      checked++;

      // exact: the carried value is the egress operand minus the ingress operand, plus the asymmetries
      const uint64_t carried = out.field_out - in.field_in;
      const uint64_t expected = out.operand - in.operand + static_cast<uint64_t>(in.asym) +
                                static_cast<uint64_t>(out.asym);
      if (carried != expected && ++exact_failures <= 4) {
        char text[300];
        std::snprintf(text, sizeof(text), "residence: frame '%s': correctionField rose by 0x%016llx, the "
                      "operands and asymmetries give 0x%016llx", out.name.c_str(),
                      static_cast<unsigned long long>(carried), static_cast<unsigned long long>(expected));
        b.fail(text);
      }

      // true residence from the core edges: egress R + L + H less the ideal ingress R_cont - L - H
      const uint64_t ideal_in = in.ideal_base - in.latency - in.hint;
      const long double truth = static_cast<long double>(static_cast<int64_t>(out.operand - ideal_in)) -
                                in.ideal_fraction;
      const int64_t seen = static_cast<int64_t>(carried - static_cast<uint64_t>(in.asym) -
                                                static_cast<uint64_t>(out.asym));
      const double deviation = static_cast<double>(static_cast<long double>(seen) - truth) / UNITS_PER_NS;
      worst = std::max(worst, std::fabs(deviation));
      const double residence_ns = us(out.time_fs - in.time_fs) * 1000;
      shortest = std::min(shortest, residence_ns);
      longest = std::max(longest, residence_ns);

      // the harness's own ideal: counter change against edge times at the nominal increment
      const long double by_time = static_cast<long double>(out.time_fs - in.time_fs) * 65536.0L / 1e6L;
      const long double by_counter = static_cast<long double>(out.operand - out.latency - out.hint) -
                                     (static_cast<long double>(in.ideal_base) + in.ideal_fraction);
      if (std::fabs(static_cast<double>(by_time - by_counter)) > 4.0) {
        b.fail("residence: frame '" + out.name + "': ideal residence disagrees with the edge times "
               "(testbench fault)");
      }
      if (std::fabs(deviation) > 2.56 && ++true_failures <= 4) {
        char text[300];
        std::snprintf(text, sizeof(text), "residence: frame '%s' (%.1f ns in the fabric): carried residence "
                      "%+.3f ns from the true residence, beyond 2.56 ns", out.name.c_str(), residence_ns,
                      deviation);
        b.fail(text);
      }

      // coverage of layouts, start lanes and asymmetry sides
      const std::string& name = out.name;
      classes[name.substr(0, name.find('_'))]++;
      classes[std::string("ingress lane ") + (in.lane4 ? "4" : "0")]++;
      classes[std::string("egress lane ") + (out.lane4 ? "4" : "0")]++;
      if (in.asym != 0 && out.asym == 0) classes["asymmetry on ingress only"]++;
      if (in.asym == 0 && out.asym != 0) classes["asymmetry on egress only"]++;
      if (in.asym != 0 && out.asym != 0) classes["asymmetry on both"]++;
    }
    std::printf("residence: %zu frames checked, residence %.1f to %.1f ns, worst deviation %.3f ns\n", checked,
                shortest, longest, worst);
    for (const char* required : {"l2", "udp4", "udp6", "vlan", "ingress lane 0", "ingress lane 4",
                                 "egress lane 0", "egress lane 4", "asymmetry on ingress only",
                                 "asymmetry on egress only", "asymmetry on both"}) {
      std::printf("residence:   %-28s %zu frames\n", required, classes[required]);
      if (classes[required] == 0) b.fail(std::string("residence: no frame of kind '") + required + "'");
    }
    if (exact_failures > 4 || true_failures > 4) {
      b.fail("residence: " + std::to_string(exact_failures) + " exact and " + std::to_string(true_failures) +
             " accuracy findings in all");
    }
  });
}

// ----------------------------------------------------------------------------
// Resets and lock
// ----------------------------------------------------------------------------
const Settings TX_ADD = rx_settings(0x3000, 0, {ADD, ADD, ADD, ADD}, 0b0100);
const Settings RX_SUB = rx_settings(0x1800, 0, {SUB, SUB, ADD, SUB}, 0b1010);

void keep_busy(Bench& b, const std::vector<Frame>& frames) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (bool ingress : {false, true}) {
      if (b.path(ingress, port).queue.size() < 4) traffic(b, ingress, port, frames, 4);
    }
  }
}

void run_busy(Bench& b, const std::vector<Frame>& frames, uint64_t time_fs) {
  const uint64_t end = b.now_fs() + time_fs;
  while (b.now_fs() < end) {
    keep_busy(b, frames);
    b.run_core(50);
  }
}

void drain_all(Bench& b) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.path(false, port).queue.clear();
    b.path(true, port).queue.clear();
  }
  b.quiesce();
  b.read_counters();
}

// a receive reset in mid-traffic on each port in turn, then relock
void test_rx_reset(Bench& b) {
  start_locked(b, {-60, 85, -5, 30, 70, -90, 10, -25}, TX_ADD, RX_SUB);
  const auto frames = load_sets({"line_rate", "l2_events", "udp4_events"});
  set_lanes(b, Lane::RANDOM, 8);
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");

  for (int port = 0; port < std::min(NUM_PORTS, 4); ++port) {
    run_busy(b, frames, 3 * US_FS);
    const uint64_t begin = b.now();
    b.rx_reset(port, 5 + port);
    b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 200);
    const std::string what = "receive reset of port " + std::to_string(port);
    // a frame still in the delay line when the reset comes is cut and may not count
    b.mark_fuzzy(begin - 200000, b.now() + 200000);

    // RX_LOCKED falls within four core cycles of the first reset edge, with LOCK_LOST
    const uint32_t status = b.read(REG_PORT_STATUS);
    if ((status >> (8 + port)) & 1) b.fail(what + ": RX_LOCKED still set after the reset");
    if (((status >> 8) & 0xFF) != (all_ports() & ~(1u << port))) {
      b.fail(what + ": another port lost RX_LOCKED (PORT_STATUS " + std::to_string(status) + ")");
    }
    const uint32_t irq = b.read(REG_IRQ_STATUS);
    if (!(irq & IRQ_LOCK_LOST)) b.fail(what + ": LOCK_LOST not set");
    b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");

    // ingress settings are gone with the reset and come back by a commit
    Settings tx = TX_ADD, rx = RX_SUB;
    tx.latency += 0x2100 * port;
    rx.latency += 0x1700 * port;
    tx.asym = rx.asym = (port % 2 ? -1 : 1) * (0x1357 + 0x999 * port);
    b.commit(port, tx, rx);
    keep_busy(b, frames);
    await_lock(b, 1u << port, what);
    expect_locked(b, all_ports(), what + ", every port");
    const uint32_t after = b.read(REG_IRQ_STATUS);
    if (after & IRQ_LOCK_LOST) b.fail(what + ": LOCK_LOST set again after the relock");
  }
  run_busy(b, frames, 3 * US_FS);
  drain_all(b);
}

// a core reset in mid-traffic: every follower relocks to the new counter
void test_core_reset(Bench& b) {
  start_locked(b, {45, -45, 100, -100, 12, -12, 60, -60}, TX_ADD, RX_SUB);
  const auto frames = load_sets({"line_rate", "l2_events"});
  run_busy(b, frames, 4 * US_FS);

  const uint64_t begin = b.now();
  b.core_reset(5);
  b.run_until([&] { return b.core_reset_left() == 0; }, 100);
  b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  const uint32_t status = b.read(REG_PORT_STATUS);
  if ((status >> 8) & 0xFF) b.fail("RX_LOCKED set in the first cycle after a core reset");
  commit_ports(b, TX_ADD, RX_SUB);
  keep_busy(b, frames);
  await_lock(b, all_ports(), "relock after the core reset");
  run_busy(b, frames, 4 * US_FS);
  drain_all(b);
}

// Receive clock stops of ten wraps of the compared counter bits, of one wrap and of 1 us. The long ones
// raise the hold, the short one makes a slip. Either way the port loses lock and acquires again.
void test_clock_stop(Bench& b) {
  start_locked(b, {-40, 90, -90, 25, 55, -15, 5, -65}, TX_ADD, RX_SUB);
  const auto frames = load_sets({"line_rate", "l2_events"});
  set_lanes(b, Lane::RANDOM, 8);

  const uint64_t WRAP_FS = 16384 * 1000000ull;
  const uint64_t durations[] = {10 * WRAP_FS, WRAP_FS, US_FS};
  for (int k = 0; k < 3; ++k) {
    const int port = (k + 1) % NUM_PORTS;
    const uint32_t others = all_ports() & ~(1u << port);
    char what[80];
    std::snprintf(what, sizeof(what), "stop of %.3f us on port %d", us(durations[k]), port);
    run_busy(b, frames, 3 * US_FS);
    b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
    const uint64_t stop = b.now_fs();
    b.stop_rx(port, durations[k]);

    // a stop of 4 us or more raises the hold, which takes RX_LOCKED down before the clock resumes
    if (durations[k] > 5 * US_FS) {
      run_busy(b, frames, 5 * US_FS);
      const uint32_t status = b.read(REG_PORT_STATUS);
      if ((status >> (8 + port)) & 1) b.fail(std::string(what) + ": RX_LOCKED still set 5 us into the stop");
    }
    while (b.now_fs() < stop + durations[k]) run_busy(b, frames, US_FS / 4);

    // the follower keeps a stale lock for a few cycles at most, then acquires again
    run_busy(b, frames, US_FS / 4);
    const uint32_t status = b.read(REG_PORT_STATUS);
    if ((status >> (8 + port)) & 1) b.fail(std::string(what) + ": RX_LOCKED set 250 ns after the clock resumed");
    if (((status >> 8) & others) != others) b.fail(std::string(what) + ": another port lost RX_LOCKED");
    if (!(b.read(REG_IRQ_STATUS) & IRQ_LOCK_LOST)) b.fail(std::string(what) + ": LOCK_LOST not set");
    const uint64_t resume = stop + durations[k];
    while (!((b.read(REG_PORT_STATUS) >> (8 + port)) & 1)) {
      if (b.now_fs() > resume + LOCK_TIME_FS + STATUS_MARGIN_FS) {
        b.fail(std::string(what) + ": no lock within 20 us after the clock resumed");
        break;
      }
      keep_busy(b, frames);
      b.run_core(8);
    }
    std::printf("%s: RX_LOCKED read 1 %.3f us after the clock resumed\n", what, us(b.now_fs() - resume));
  }
  run_busy(b, frames, 3 * US_FS);
  drain_all(b);
}

// frames of unlocked ports: every subtract and add leaves with the error character and counts as errored
void test_unlocked(Bench& b) {
  b.run_core(24);
  commit_ports(b, TX_ADD, rx_settings(0x800, 0, {SUB, ADD, SUB, ADD}, 0b0110));
  const auto frames = load_sets({"line_rate"});
  const size_t count = 24;
  for (int port = 0; port < NUM_PORTS; ++port) traffic(b, true, port, frames, count);
  b.quiesce();
  const uint32_t status = b.read(REG_PORT_STATUS);
  if ((status >> 8) & 0xFF) b.fail("RX_LOCKED set before SETTLE and TF_LOCK_COUNT receive cycles");
  for (int port = 0; port < NUM_PORTS; ++port) {
    const uint32_t errored = b.read(counter_reg(port, 2));
    const uint32_t edited = b.read(counter_reg(port, 0));
    if (errored != count || edited != 0) {
      b.fail("port " + std::to_string(port) + ": " + std::to_string(errored) + " errored and " +
             std::to_string(edited) + " edited frames, expected " + std::to_string(count) + " errored");
    }
  }
  for (int port = 0; port < NUM_PORTS; ++port) {
    const Segment& segment = b.path(true, port).segments.back();
    for (const StartInfo& start : segment.starts) {
      const uint64_t time = segment.time_fs[start.index];
      if (b.time_state(port, time).window != TimeWindow::INVALID) {
        b.fail("unlocked: traffic of port " + std::to_string(port) + " ran past the unlocked window");
        break;
      }
    }
  }
  b.read_counters();
}

// 64-byte frames at the minimum gap on every port in both directions
void test_time_line_rate(Bench& b) {
  start_locked(b, {-75, 75}, rx_settings(0x2000, 0, {ADD, ADD, ADD, ADD}, 0b0001),
               rx_settings(0x3000, 0, {SUB, ADD, SUB, SUB}, 0b0010));
  const auto frames = load_sets({"line_rate"});
  for (Lane lane : {Lane::ZERO, Lane::FOUR}) {
    set_lanes(b, lane);
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (bool ingress : {false, true}) {
        for (int k = 0; k < 300; ++k) b.send(ingress, port, Send{frames[k % frames.size()]});
      }
    }
    b.quiesce();
  }
  b.read_counters();
  for (int index = 0; index < NUM_PATHS; ++index) {
    const PathState& state = b.path(index >= NUM_PORTS, index % NUM_PORTS);
    size_t close = 0;
    for (const Segment& segment : state.segments) {
      for (size_t k = 1; k < segment.starts.size(); ++k) {
        if (segment.starts[k].index - segment.starts[k - 1].index == 10) close++;
      }
    }
    if (close < 590) b.fail(state.name + ": only " + std::to_string(close) + " frames at the minimum gap");
  }
}

// ----------------------------------------------------------------------------
// Corner cases
// ----------------------------------------------------------------------------
void lock_and_commit(Bench& b, const Settings& tx, const Settings& rx) {
  start_locked(b, {-100, -63, -26, 11, 48, 85, -78, -41}, tx, rx);
}

// loads across a second rollover and steps while ingress frames are between sample and field
void test_time_of_day(Bench& b) {
  lock_and_commit(b, rx_settings(0x1000, 0, {3, ADD, 3, ADD}, 0), RX_SUB);
  const auto frames = load_sets({"line_rate", "udp4_events"});
  set_lanes(b, Lane::RANDOM);
  for (int pass = 0; pass < 3; ++pass) {
    b.write(REG_PHC_SEC_HI, 0);
    b.write(REG_PHC_SEC_LO, 41 + pass);
    b.write(REG_PHC_NSEC, 999999000 + 13 * pass);
    b.write(REG_PHC_CMD, PHC_LOAD);
    run_busy(b, frames, 2 * US_FS);
  }
  const uint32_t nsec[] = {500000000, 1, 999999999, 3, 123456789, 700000000};
  for (int k = 0; k < 24; ++k) {
    keep_busy(b, frames);
    b.run_core(64 + b.rng() % 11);
    b.write(REG_PHC_SEC_HI, (k % 3 == 1) ? 0xFFFF : 0);
    b.write(REG_PHC_SEC_LO, (k % 3 == 1) ? 0xFFFFFFFF : k % 2);
    b.write(REG_PHC_NSEC, nsec[k % 6]);
    b.write(REG_PHC_CMD, (k % 4 == 3) ? PHC_LOAD : PHC_STEP);
  }
  run_busy(b, frames, 2 * US_FS);
  drain_all(b);
}

// correctionField split across words by lane-4 starts, every layout, then lane 0
void test_time_start_lanes(Bench& b) {
  lock_and_commit(b, make_settings(0, 0, PASS), rx_settings(0x2468, 0, {SUB, ADD, SUB, ADD}, 0b0101));
  const auto frames = load_sets({"l2_events", "udp4_events", "udp6_events", "vlan_events", "ipv4_options"});
  for (Lane lane : {Lane::FOUR, Lane::ZERO}) {
    set_lanes(b, lane);
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (const Frame& frame : frames) b.send(true, port, Send{frame});
    }
    b.quiesce();
  }
  b.read_counters();
}

// error and terminate characters inside and just after the rewritten fields on ingress
void test_time_control_chars(Bench& b) {
  lock_and_commit(b, make_settings(0, 0, PASS), rx_settings(0x700, 0, {SUB, ADD, PASS, PASS}, 0b0101));
  std::vector<Frame> frames;
  for (const Frame& frame : load_sets({"l2_events", "udp4_events"})) {
    const Parsed parsed = parse_frame(frame.bytes);
    if (parsed.msg_type == 0 || parsed.msg_type == 1) frames.push_back(frame);
  }
  int count = 0;
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (const Frame& frame : frames) {
      const Parsed parsed = parse_frame(frame.bytes);
      std::vector<size_t> offsets = {parsed.ptp_off + 6,  parsed.ptp_off + 8,  parsed.ptp_off + 12,
                                     parsed.ptp_off + 15, parsed.ptp_off + 16, parsed.ptp_off + 19,
                                     parsed.ptp_off + 20, frame.bytes.size() - 1};
      if (parsed.cls == 2) offsets.push_back(parsed.csum_off);
      for (uint8_t character : {uint8_t{0xFE}, uint8_t{0xFD}}) {
        Send send;
        send.frame = frame;
        send.inject_offset = static_cast<int>(offsets[(count / 2 + port) % offsets.size()]);
        send.inject_char = character;
        send.lane4 = (count >> 1) & 1;
        b.send(true, port, send);
        count++;
        // a clean frame between them, which must be edited
        b.send(true, port, Send{frame});
      }
    }
  }
  b.quiesce();
  b.read_counters();
}

// the action phases of ingress_actions with a locked follower
void test_time_actions(Bench& b) {
  lock_and_commit(b, make_settings(0, 0, PASS), rx_settings(0x800, -0x800, {SUB, ADD, 3, PASS}, 0b0010));
  const auto frames = load_sets({"l2_events", "udp4_events"});
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (const Frame& frame : frames) b.send(true, port, Send{frame});
  }
  b.quiesce();
  b.read_counters();
  const Settings phases[] = {make_settings(0x800, 0, 3), make_settings(0x800, 0, PASS, false, true),
                             make_settings(0x800, 0x1234, PASS, true), make_settings(0x800, 0x1234, SUB, true, true),
                             make_settings(0x800, 0, PASS)};
  for (const Settings& rx : phases) {
    for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, make_settings(0, 0, PASS), rx);
    for (int port = 0; port < NUM_PORTS; ++port) {
      for (const Frame& frame : frames) b.send(true, port, Send{frame});
    }
    b.quiesce();
    b.read_counters();
  }
}

// a short ingress subtract after lock, for the builds of other parameters
void test_time_ingress(Bench& b) {
  lock_and_commit(b, rx_settings(0x1000, 0, {ADD, ADD, ADD, ADD}, 0),
                  rx_settings(0x1000, 0, {SUB, SUB, SUB, SUB}, 0b0001));
  const auto frames = load_sets({"l2_events", "udp4_events", "vlan_events"});
  set_lanes(b, Lane::ALTERNATE);
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (const Frame& frame : frames) {
      b.send(true, port, Send{frame});
      b.send(false, port, Send{frame});
    }
  }
  b.quiesce();
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Stale time windows
// ----------------------------------------------------------------------------
// One frame per trial, aimed at receive cycle k after the port's clock resumes from a 10 us stop or
// after the core reset is asserted. Cycle 0 ends at the first receive edge after the resume, or after
// the first core edge that samples i_rst_n low. The frame must be edited within the accuracy bound or
// handled as a frame whose time is invalid.
constexpr int STALE_LAST = 8;
constexpr uint64_t STALE_STOP_FS = 10 * US_FS;

bool wait_port_lock(Bench& b, int port, uint64_t limit_fs, const std::string& what) {
  const uint64_t end = b.now_fs() + limit_fs;
  while (!((b.read(REG_PORT_STATUS) >> (8 + port)) & 1)) {
    if (b.now_fs() > end) {
      b.fail(what + ": RX_LOCKED[" + std::to_string(port) + "] not set within " + std::to_string(us(limit_fs)) +
             " us");
      return false;
    }
    b.run_core(16);
  }
  return true;
}

void check_stale(Bench& b, const std::vector<StaleTrial>& trials) {
  for (const StaleTrial& trial : trials) {
    char what[120];
    std::snprintf(what, sizeof(what), "%s, port %d, frame aimed at receive cycle %d",
                  trial.stop ? "clock stop" : "core reset", trial.port, trial.cycle);
    PathState& path = b.path(true, trial.port);
    int seen_cycle = -100;
    for (const Segment& segment : path.segments) {
      for (const StartInfo& start : segment.starts) {
        if (start.send_id == trial.send_id) seen_cycle = stale_cycle(trial, segment, start.index);
      }
    }
    if (seen_cycle != trial.cycle) {
      b.fail(std::string(what) + ": the start fell in receive cycle " + std::to_string(seen_cycle) +
             " (testbench placement)");
      continue;
    }
    const TimeRecord* record = nullptr;
    for (const TimeRecord& candidate : b.time_records) {
      if (candidate.ingress && candidate.port == trial.port && candidate.send_id == trial.send_id) record = &candidate;
    }
    if (!record) {
      b.fail(std::string(what) + ": no correctionField record of the frame");
      continue;
    }
    const bool changed = record->field_out != record->field_in;
    const double error = to_ns_units(record->error);
    if (changed && !record->written) {
      b.fail(std::string(what) + ": correctionField written, where the rules leave no valid time or settings");
    } else if (record->written && !record->has_ideal) {
      b.fail(std::string(what) + ": edited with a time taken while the residence counter was in reset");
    } else if (record->written && std::fabs(error) > 2.56) {
      char text[240];
      std::snprintf(text, sizeof(text), "%s: edited with a time %+.3f ns from its ideal, beyond 2.56 ns", what, error);
      b.fail(text);
    }
    if (record->written) {
      std::printf("%s: edited, %+.3f ns from its ideal\n", what, error);
    } else {
      std::printf("%s: time invalid, correctionField kept\n", what);
    }
  }
}

void stale_windows(Bench& b, bool stop) {
  const Settings tx = make_settings(0, 0, PASS);
  const Settings rx = rx_settings(0x1800, 0, {SUB, ADD, SUB, ADD}, 0);
  start_locked(b, {35, -70, 80, -20, 55, -45, 15, -95}, tx, rx);
  const auto frames = load_sets({"l2_events"});
  auto trials = std::make_shared<std::vector<StaleTrial>>();

  for (int cycle = 0; cycle <= STALE_LAST; ++cycle) {
    StaleTrial trial;
    trial.port = cycle % NUM_PORTS;
    trial.cycle = cycle;
    trial.stop = stop;
    const std::string what = std::string(stop ? "clock stop" : "core reset") + " trial " + std::to_string(cycle);
    if (stop && !wait_port_lock(b, trial.port, 2 * LOCK_TIME_FS, what)) return;
    b.quiesce(20);

    // the start word is driven 24 receive cycles from now
    PathState& path = b.path(true, trial.port);
    const uint64_t word = path.cycle + 24;
    trial.send_id = place_frame(b, trial.port, frames[(5 * cycle) % frames.size()], word, cycle & 1);
    if (stop) {
      b.run_until([&] { return path.cycle >= word - cycle; }, 200);
      trial.event_fs = b.now_fs();
      b.stop_rx(trial.port, STALE_STOP_FS);
      b.run_until([&] { return b.now_fs() > trial.event_fs + STALE_STOP_FS + 4 * US_FS; }, 20000);
    } else {
      // the reset is driven at the next core edge and first sampled at the one after
      b.run_until([&] { return path.cycle + 1 >= word - cycle; }, 200);
      b.core_reset(5);
      b.run_until([&] { return b.core_in_reset(); }, 10);
      trial.event_fs = b.now_fs() + CORE_PERIOD_FS;
      b.run_until([&] { return b.core_reset_left() == 0 && !b.core_in_reset(); }, 100);
      b.mark_fuzzy(trial.event_fs / 1000 - 200000, b.now() + 200000);
      commit_ports(b, tx, rx);
      await_lock(b, all_ports(), what);
    }
    trials->push_back(trial);
  }
  b.quiesce();
  b.read_counters();
  b.final_checks.push_back([&b, trials] { check_stale(b, *trials); });
}

void test_stale_stop(Bench& b) { stale_windows(b, true); }

void test_stale_core(Bench& b) { stale_windows(b, false); }

// ----------------------------------------------------------------------------
// Follower settings written while locked
// ----------------------------------------------------------------------------
// Polls RX_LOCKED while frames flow. Returns the ports of must_hold that read unlocked.
uint32_t hold_lock(Bench& b, const std::vector<Frame>& frames, uint64_t time_fs, uint32_t must_hold,
                   const std::string& what) {
  const uint64_t end = b.now_fs() + time_fs;
  uint32_t lost = 0;
  while (b.now_fs() < end) {
    keep_busy(b, frames);
    b.run_core(40);
    lost |= must_hold & ~(b.read(REG_PORT_STATUS) >> 8);
  }
  if (lost) {
    char text[200];
    std::snprintf(text, sizeof(text), "%s: RX_LOCKED of ports 0x%x read 0, expected every port of 0x%x locked",
                  what.c_str(), lost, must_hold);
    b.fail(text);
  }
  return lost;
}

// every ingress time taken while the follower reported lock lies within 2.56 ns of its ideal
void check_locked_times(Bench& b) {
  size_t count = 0, beyond = 0;
  double worst = 0;
  for (const TimeRecord& record : b.time_records) {
    if (!record.ingress || !record.written || (record.op != SUB && record.op != ADD) || !record.has_ideal) continue;
    count++;
    const double error = to_ns_units(record.error);
    worst = std::max(worst, std::fabs(error));
    if (std::fabs(error) <= 2.56) continue;
    if (++beyond <= 8) {
      char text[200];
      std::snprintf(text, sizeof(text), "rx%d: frame '%s' sampled at %.3f us: ingress operand %+.3f ns from its "
                    "ideal, beyond 2.56 ns", record.port, record.name.c_str(), us(record.time_fs), error);
      b.fail(text);
    }
  }
  std::printf("locked ingress times: %zu, worst %.3f ns, %zu beyond 2.56 ns\n", count, worst, beyond);
  if (count == 0) b.fail("no ingress time of a locked follower was measured");
}

void test_follower_settings(Bench& b) {
  const Settings tx = rx_settings(0x3000, 0, {ADD, ADD, ADD, ADD}, 0);
  const Settings rx = rx_settings(0x1800, 0, {SUB, ADD, SUB, ADD}, 0b0100);
  start_locked(b, {60, -45, 95, -30, 25, -80, 40, -100}, tx, rx);
  const auto frames = load_sets({"line_rate", "l2_events", "udp4_events"});
  set_lanes(b, Lane::RANDOM, 8);
  b.final_checks.push_back([&b] { check_locked_times(b); });
  hold_lock(b, frames, 4 * US_FS, all_ports(), "before any follower setting");

  // faster gains, taken up port by port
  b.expect_write(REG_TF_GAIN, (13u << 8) | 5, true, "TF_GAIN");
  hold_lock(b, frames, 4 * US_FS, all_ports(), "TF_GAIN written, no commit");
  for (int port = 0; port < NUM_PORTS; ++port) {
    commit_port(b, port, tx, rx);
    hold_lock(b, frames, 3 * US_FS, all_ports(), "TF_GAIN committed to port " + std::to_string(port));
  }

  // a shorter lock count keeps the lock
  b.expect_write(REG_TF_LOCK_COUNT, 512, true, "TF_LOCK_COUNT");
  for (int port = 0; port < NUM_PORTS; ++port) {
    commit_port(b, port, tx, rx);
    hold_lock(b, frames, 3 * US_FS, all_ports(), "TF_LOCK_COUNT committed to port " + std::to_string(port));
  }

  // a bound that no filtered error meets takes the lock of the committed port only, and the reset
  // bound brings it back after TF_LOCK_COUNT + 1 receive cycles in bound
  for (int port = 0; port < NUM_PORTS; ++port) {
    const std::string what = "port " + std::to_string(port);
    const uint32_t others = all_ports() & ~(1u << port);
    b.expect_write(REG_TF_LOCK_BOUND, 0x100, true, "TF_LOCK_BOUND");
    hold_lock(b, frames, 4 * US_FS, all_ports(), "TF_LOCK_BOUND 0x100 written, no commit");
    commit_port(b, port, tx, rx);
    const uint64_t limit = b.now_fs() + 50 * US_FS;
    uint32_t lost = 0;
    bool locked = true;
    while (locked && b.now_fs() < limit) {
      keep_busy(b, frames);
      b.run_core(40);
      const uint32_t status = b.read(REG_PORT_STATUS) >> 8;
      lost |= others & ~status;
      locked = (status >> port) & 1;
    }
    if (locked) b.fail("TF_LOCK_BOUND 0x100 committed to " + what + ": RX_LOCKED still set after 50 us");
    if (lost) b.fail("TF_LOCK_BOUND 0x100 committed to " + what + " alone: other ports lost RX_LOCKED");

    b.expect_write(REG_TF_LOCK_BOUND, 0x8000, true, "TF_LOCK_BOUND");
    const uint64_t go = b.now_fs();
    commit_port(b, port, tx, rx);
    if (wait_port_lock(b, port, 20 * US_FS, "TF_LOCK_BOUND 0x8000 committed to " + what)) {
      const double cycles = static_cast<double>(b.now_fs() - go) / CORE_PERIOD_FS;
      std::printf("%s locked again %.0f cycles after the commit began\n", what.c_str(), cycles);
      if (cycles < 513) {
        b.fail(what + " locked again " + std::to_string(cycles) + " cycles after the commit began, before 513 "
               "receive cycles in bound");
      }
      // the commit handshake takes up to 256 core cycles, RX_LOCKED and its read a few more
      if (cycles > 513 + 256 + 128) {
        b.fail(what + " locked again " + std::to_string(cycles) + " cycles after the commit began, where "
               "TF_LOCK_COUNT 512 gives 513 receive cycles in bound after the commit");
      }
    }
    hold_lock(b, frames, 3 * US_FS, all_ports(), "after the relock of " + what);
  }

  // reset values on every port
  b.expect_write(REG_TF_GAIN, 0xE06, true, "TF_GAIN");
  b.expect_write(REG_TF_LOCK_COUNT, 4096, true, "TF_LOCK_COUNT");
  for (int port = 0; port < NUM_PORTS; ++port) commit_port(b, port, tx, rx);
  hold_lock(b, frames, 6 * US_FS, all_ports(), "reset settings committed");
  drain_all(b);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
const RegisterTest registered[] = {
    {"time_accuracy_a", test_accuracy_a},
    {"time_accuracy_b", test_accuracy_b},
    {"time_accuracy_wander", test_accuracy_wander},
    {"time_residence", test_residence},
    {"time_rx_reset", test_rx_reset},
    {"time_core_reset", test_core_reset},
    {"time_unlocked", test_unlocked},
    {"time_clock_stop", test_clock_stop},
    {"time_line_rate", test_time_line_rate},
    {"time_of_day", test_time_of_day},
    {"time_start_lanes", test_time_start_lanes},
    {"time_control_chars", test_time_control_chars},
    {"time_actions", test_time_actions},
    {"time_ingress", test_time_ingress},
    {"time_stale_stop", test_stale_stop},
    {"time_stale_core", test_stale_core},
    {"time_follower_settings", test_follower_settings},
};

}  // namespace
