// ============================================================================
// tests_rate.cpp: follower accuracy across residence rate steps
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"

using namespace bench;

namespace {

constexpr double UNITS_PER_NS = 65536.0;
constexpr double TOLERANCE_NS = static_cast<double>(ACCURACY_UNITS) / UNITS_PER_NS;
constexpr uint64_t FIRST_PHASE_FS = 10 * US_FS;
constexpr uint64_t STEP_PHASE_FS = 20 * US_FS;
constexpr uint64_t LOCK_LIMIT_FS = LOCK_TIME_FS + 8 * US_FS;
constexpr size_t REPORTED = 8;

// receive offsets by port, both ends of the range among them
const double RX_PPM[] = {-100, -20, 20, 100, -50, 50, 0, 75};

uint32_t all_ports() { return (1u << NUM_PORTS) - 1; }

double us(uint64_t time_fs) { return static_cast<double>(time_fs) / US_FS; }

// ----------------------------------------------------------------------------
// Traffic and lock
// ----------------------------------------------------------------------------
std::vector<Frame> event_frames() {
  std::vector<Frame> all;
  for (const char* set : {"line_rate", "l2_events", "udp4_events", "vlan_events"}) {
    const auto frames = load_frames(set);
    all.insert(all.end(), frames.begin(), frames.end());
  }
  return all;
}

void top_up(Bench& b, const std::vector<Frame>& frames) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    PathState& state = b.path(true, port);
    while (state.queue.size() < 8) {
      Send send;
      send.frame = frames[b.rng() % frames.size()];
      b.send(true, port, send);
    }
  }
}

// Runs traffic and polls RX_LOCKED. Returns the ports that read unlocked.
uint32_t run_traffic(Bench& b, const std::vector<Frame>& frames, uint64_t time_fs) {
  const uint64_t end = b.now_fs() + time_fs;
  uint32_t lost = 0;
  while (b.now_fs() < end) {
    top_up(b, frames);
    b.run_core(40);
    lost |= all_ports() & ~(b.read(REG_PORT_STATUS) >> 8);
  }
  return lost;
}

// time at which every port read RX_LOCKED, 0 if one did not within the limit
uint64_t lock_all(Bench& b, const std::vector<Frame>& frames) {
  const uint64_t begin = b.now_fs();
  while (b.now_fs() < begin + LOCK_LIMIT_FS) {
    top_up(b, frames);
    b.run_core(40);
    if (((b.read(REG_PORT_STATUS) >> 8) & all_ports()) == all_ports()) return b.now_fs();
  }
  b.fail("RX_LOCKED of every port not set within " + std::to_string(us(LOCK_LIMIT_FS)) + " us of the commits");
  return 0;
}

// {NS, FRAC} of the reset increment moved by the given rate
uint64_t increment_at(double ppm) {
  return static_cast<uint64_t>(std::llround(static_cast<long double>(INCREMENT) * (1.0L + ppm * 1e-6L)));
}

void write_increment(Bench& b, uint64_t increment) {
  b.expect_write(REG_PHC_INCR_FRAC, static_cast<uint32_t>(increment), true, "PHC_INCR_FRAC");
  b.expect_write(REG_PHC_INCR_NS, static_cast<uint32_t>(increment >> 32), true, "PHC_INCR_NS");
}

// ----------------------------------------------------------------------------
// Rate steps
// ----------------------------------------------------------------------------
struct Phase {
  std::string name;
  double rate_ppm = 0;  // residence rate against the reset increment
  uint64_t from_fs = 0;
};

struct Figures {
  size_t count = 0;
  double worst = 0, sum = 0;
};

// The residence rate goes up by the step, back, down by the step and back, each write of PHC_INCR_NS in
// traffic. Every ingress operand of a locked follower is checked against the ideal of the model counter,
// which runs on the written increments, and the lock must hold through every step.
void rate_steps(Bench& b, double step_ppm) {
  const Settings tx = make_settings(0, 0, PASS);
  const Settings rx = per_type(0x12345, 0, {SUB, ADD, SUB, ADD}, 0b1100);
  const auto frames = event_frames();
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.set_rx_ppm(port, RX_PPM[port % (sizeof(RX_PPM) / sizeof(RX_PPM[0]))]);
    b.path(true, port).plan.lane = Lane::RANDOM;
    b.path(true, port).plan.random_gap = 24;
  }
  b.run_core(24);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, rx);
  const uint64_t locked = lock_all(b, frames);
  if (locked == 0) return;
  std::printf("rate step: every port locked at %.3f us\n", us(locked));
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");

  // phases, each begun by the write that ends its PHC_INCR_NS access
  std::vector<Phase> phases;
  uint32_t lost = 0;
  phases.push_back(Phase{"reset increment", 0, locked});
  lost |= run_traffic(b, frames, FIRST_PHASE_FS);
  for (double rate : {step_ppm, 0.0, -step_ppm, 0.0}) {
    const uint64_t increment = increment_at(rate);
    write_increment(b, increment);
    const double actual = (static_cast<double>(increment) / static_cast<double>(INCREMENT) - 1.0) * 1e6;
    char name[80];
    std::snprintf(name, sizeof(name), "%s %+.0f ppm", rate == 0 ? "back to" : "step to", rate);
    phases.push_back(Phase{name, actual, b.now_fs()});
    lost |= run_traffic(b, frames, STEP_PHASE_FS);
  }
  const uint64_t end = b.now_fs();
  if (lost) {
    char text[160];
    std::snprintf(text, sizeof(text), "RX_LOCKED of ports 0x%x read 0 across the rate steps", lost);
    b.fail(text);
  }
  if (b.read(REG_IRQ_STATUS) & IRQ_LOCK_LOST) b.fail("LOCK_LOST set across the rate steps");
  for (int port = 0; port < NUM_PORTS; ++port) b.path(true, port).queue.clear();
  b.quiesce();

  b.final_checks.push_back([&b, phases, end] {
    std::vector<std::vector<Figures>> figures(phases.size(), std::vector<Figures>(NUM_PORTS));
    size_t beyond = 0, unwritten = 0;
    double worst = 0;
    for (const TimeRecord& record : b.time_records) {
      if (!record.ingress || (record.op != SUB && record.op != ADD) || !record.has_ideal) continue;
      if (record.time_fs < phases.front().from_fs || record.time_fs >= end) continue;
      size_t phase = 0;
      while (phase + 1 < phases.size() && record.time_fs >= phases[phase + 1].from_fs) phase++;

      // a time left invalid means the lock fell
      if (!record.written) {
        if (++unwritten <= REPORTED) {
          char text[240];
          std::snprintf(text, sizeof(text), "rx%d: frame '%s' sampled at %.3f us (%s) left without its correction",
                        record.port, record.name.c_str(), us(record.time_fs), phases[phase].name.c_str());
          b.fail(text);
        }
        continue;
      }
      const double error = static_cast<double>(record.error) / UNITS_PER_NS;
      Figures& entry = figures[phase][record.port];
      entry.count++;
      entry.worst = std::max(entry.worst, std::fabs(error));
      entry.sum += error;
      worst = std::max(worst, std::fabs(error));
      if (std::fabs(error) > TOLERANCE_NS && ++beyond <= REPORTED) {
        char text[240];
        std::snprintf(text, sizeof(text), "rx%d: frame '%s' sampled at %.3f us (%s): ingress operand %+.3f ns from "
                      "its ideal, beyond 2.56 ns", record.port, record.name.c_str(), us(record.time_fs), error,
                      phases[phase].name.c_str());
        b.fail(text);
      }
    }

    for (size_t phase = 0; phase < phases.size(); ++phase) {
      Figures all;
      for (int port = 0; port < NUM_PORTS; ++port) {
        const Figures& entry = figures[phase][port];
        all.count += entry.count;
        all.worst = std::max(all.worst, entry.worst);
        all.sum += entry.sum;
        if (entry.count == 0) {
          b.fail("rx" + std::to_string(port) + ": no ingress operand measured in phase '" + phases[phase].name + "'");
          continue;
        }
        std::printf("rate step: %-18s rate %+9.3f ppm, port %d at %+4.0f ppm: %5zu operands, worst %.3f ns, "
                    "mean %+.3f ns\n", phases[phase].name.c_str(), phases[phase].rate_ppm, port,
                    RX_PPM[port % (sizeof(RX_PPM) / sizeof(RX_PPM[0]))], entry.count, entry.worst,
                    entry.sum / entry.count);
      }
      if (all.count != 0) {
        std::printf("rate step: %-18s every port: %zu operands, worst %.3f ns, mean %+.3f ns\n",
                    phases[phase].name.c_str(), all.count, all.worst, all.sum / all.count);
      }
    }
    std::printf("rate step: worst %.3f ns, %zu operands beyond 2.56 ns, %zu frames left without correction\n",
                worst, beyond, unwritten);
    if (beyond > REPORTED) b.fail(std::to_string(beyond) + " ingress operands beyond 2.56 ns in all");
    if (unwritten > REPORTED) b.fail(std::to_string(unwritten) + " frames left without correction in all");
  });
}

void test_rate_step(Bench& b) { rate_steps(b, 1500); }

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
const RegisterTest registered[] = {
    {"time_rate_step", test_rate_step},
};

}  // namespace
