// ============================================================================
// tests_storage.cpp: held register, queue and event state across writes and resets
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "steps.h"
#include "placement.h"
#include "tsq_model.h"

using namespace bench;
using namespace steps;
using agr_model::Timeline;
using agr_model::TsqTag;
using agr_model::Units;

namespace {

constexpr uint32_t SET_PORT_MASK = 0x7;
constexpr uint32_t ACTIONS_MASK = 0xFFFF;
constexpr uint32_t STROBE_PERIOD_MIN = 32;
constexpr uint64_t NONE = ~uint64_t{0};

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
size_t send_frame(Bench& b, bool ingress, int port, const Frame& frame, int lane4 = -1) {
  PathState& path = b.path(ingress, port);
  Send send;
  send.frame = frame;
  send.lane4 = lane4;
  b.send(ingress, port, send);
  return path.sends.size() + path.queue.size() - 1;
}

// ----------------------------------------------------------------------------
// Expected queue entries
// ----------------------------------------------------------------------------
struct Entry {
  uint64_t start_ps = 0;
  uint32_t tag = 0;
  uint32_t time = 0;
  bool ingress = false;
  agr_model::Sample sample;
  std::string what;
};

// frames of the given direction whose start entered after from_ps and whose action queues them,
// in the order of their starts
std::vector<Entry> frame_entries(Bench& b, bool ingress, uint64_t from_ps) {
  std::vector<Entry> list;
  for (int port = 0; port < NUM_PORTS; ++port) {
    PathState& path = b.path(ingress, port);
    for (const Segment& segment : path.segments) {
      for (const StartInfo& start : segment.starts) {
        if (segment.time[start.index] <= from_ps) continue;
        const Frame& frame = path.sends[start.send_id].frame;
        const agr_model::PtpFields fields = agr_model::ptp_fields(frame.bytes, MAX_VLAN);
        if (!fields.found) continue;
        const agr_model::Sample sample = b.frame_sample(path, segment, start.index);
        if (!sample.settings_valid || !sample.settings.actions[fields.msg_type & 3].enqueue) continue;
        Entry entry;
        entry.start_ps = segment.time[start.index];
        TsqTag tag;
        tag.port = port;
        tag.ingress = ingress;
        tag.msg_type = fields.msg_type & 3;
        tag.domain = fields.domain;
        tag.seq_id = fields.seq_id;
        entry.tag = agr_model::pack_tag(tag);
        entry.ingress = ingress;
        entry.sample = sample;
        if (!ingress) entry.time = agr_model::egress_time_word(sample);
        entry.what = path.name + " seq " + hex(static_cast<uint32_t>(fields.seq_id));
        list.push_back(entry);
      }
    }
  }
  std::stable_sort(list.begin(), list.end(),
                   [](const Entry& x, const Entry& y) { return x.start_ps < y.start_ps; });
  return list;
}

void expect_entry(Bench& b, const Entry& want, uint32_t tag, uint32_t time, const std::string& what) {
  if ((tag & 0x7FFFFFFF) != want.tag || (!want.ingress && time != want.time)) {
    b.fail(what + ": TSQ_TAG " + hex(tag) + " TSQ_TIME " + hex(time) + ", expected " + want.what + " tag " +
           hex(want.tag) + (want.ingress ? "" : " time " + hex(want.time)));
  }
  if (tag >> 31) b.fail(what + ": STEP set on " + want.what + " with no load or step");
}

// ----------------------------------------------------------------------------
// Register reset values
// ----------------------------------------------------------------------------
struct RegisterValue {
  uint32_t offset;
  uint32_t value;
  uint32_t mask;
};

// every read-write register, with the value written before the reset
const std::vector<RegisterValue>& written_values() {
  static const std::vector<RegisterValue> values = {
      {REG_IRQ_ENABLE, 0x1A5, 0x1FF},
      {REG_SET_PORT, 0x3, SET_PORT_MASK},
      {REG_SET_TX_LATENCY, 0xABCDEF, LATENCY_MASK},
      {REG_SET_RX_LATENCY, 0x123457, LATENCY_MASK},
      {REG_SET_ASYMMETRY, 0x0876543, ~0u},
      {REG_SET_TX_ACTIONS, 0x5D4D, ACTIONS_MASK},
      {REG_SET_RX_ACTIONS, 0x3A2B, ACTIONS_MASK},
      {REG_PHC_INCR_FRAC, 0x12345678, ~0u},
      {REG_PHC_SEC_HI, 0xBEEF, 0xFFFF},
      {REG_PHC_SEC_LO, 0x07654321, ~0u},
      {REG_PHC_NSEC, 123456789, 0x3FFFFFFF},
      {REG_PHC_SLEW_TOTAL, 0x55, ~0u},
      {REG_PHC_SLEW_RATE, 0x1234, 0x7FFFFFFF},
      {REG_TF_GAIN, 0x0B05, 0x1F1F},
      {REG_TF_LOCK_BOUND, 0x4100, 0xFFFF},
      {REG_TF_LOCK_COUNT, 0x2300, 0xFFFF},
      {REG_PPS_WIDTH, 0x77, 0xFFFF},
      {REG_STROBE_SEC, 0x1000, ~0u},
      {REG_STROBE_NSEC, 5000, 0x3FFFFFFF},
      {REG_STROBE_PERIOD, 1000, 0x3FFFFFFF},
      {REG_EVENT_CTRL, 0xF, 0xF},
  };
  return values;
}

// every mapped register and its reset value; the counters of each port follow
std::vector<RegisterValue> reset_values() {
  std::vector<RegisterValue> values = {
      {REG_ID, ID_VALUE, ~0u},
      {REG_CONFIG, NUM_PORTS | (MAX_VLAN << 4) | (TSQ_DEPTH << 8), ~0u},
      {REG_IRQ_STATUS, 0, ~0u},
      {REG_IRQ_ENABLE, 0, ~0u},
      {REG_PORT_STATUS, 0, 0xFFFF00},  // RX_READY follows the running receive domains
      {REG_RX_DROPPED, 0, ~0u},
      {REG_SET_PORT, 0, ~0u},
      {REG_SET_TX_LATENCY, 0, ~0u},
      {REG_SET_RX_LATENCY, 0, ~0u},
      {REG_SET_ASYMMETRY, 0, ~0u},
      {REG_SET_TX_ACTIONS, 0, ~0u},
      {REG_SET_RX_ACTIONS, 0, ~0u},
      {REG_SET_COMMIT, 0, ~0u},
      {REG_PHC_CMD, 0, ~0u},
      {REG_PHC_STATUS, 0, ~0u},
      {REG_PHC_INCR_FRAC, 0x8F5C28F6, ~0u},
      {REG_PHC_INCR_NS, 0x2, ~0u},
      {REG_PHC_SEC_HI, 0, ~0u},
      {REG_PHC_SEC_LO, 0, ~0u},
      {REG_PHC_NSEC, 0, ~0u},
      {REG_PHC_RES_HI, 0, ~0u},
      {REG_PHC_RES_LO, 0, ~0u},
      {REG_PHC_SLEW_TOTAL, 0, ~0u},
      {REG_PHC_SLEW_RATE, 0, ~0u},
      {REG_TF_GAIN, 0xE06, ~0u},
      {REG_TF_LOCK_BOUND, 0x8000, ~0u},
      {REG_TF_LOCK_COUNT, 0x1000, ~0u},
      {REG_TSQ_STATUS, 0, ~0u},
      {REG_TSQ_TIME, 0, ~0u},
      {REG_TSQ_DROPS, 0, ~0u},
      {REG_PPS_WIDTH, 0, ~0u},
      {REG_STROBE_SEC, 0, ~0u},
      {REG_STROBE_NSEC, 0, ~0u},
      {REG_STROBE_PERIOD, 0, ~0u},
      {REG_STROBE_CTRL, 0, ~0u},
      {REG_EVENT_CTRL, 0, ~0u},
  };
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int kind = 0; kind < 3; ++kind) values.push_back({counter_reg(port, kind), 0, ~0u});
  }
  return values;
}

// Every register away from its reset value, entries in the queue and traffic on every path, then
// a write whose edge E is followed by the core reset from the next cycle on. The reads after the
// reset run back to back from its first cycle.
void test_storage_reset_values(Bench& b) {
  auto monitor = attach(b);
  boot(b);
  const auto frames = load_frames("tsq_events");
  const int port = NUM_PORTS > 2 ? 2 : NUM_PORTS - 1;

  // held state away from reset
  b.expect_write(REG_PHC_CMD, PHC_CAPTURE, true, "CAPTURE");
  for (const RegisterValue& entry : written_values()) {
    b.expect_write(entry.offset, entry.value, true, "non-reset value");
  }
  b.expect_write(REG_PHC_INCR_NS, 3, true, "PHC_INCR_NS");
  b.expect_write(REG_PHC_CMD, PHC_STEP, true, "STEP");
  wait_idle_phc(b);
  b.expect_write(REG_PHC_CMD, PHC_SLEW, true, "SLEW");
  b.expect_write(REG_STROBE_CTRL, 1, true, "STROBE_CTRL arm");
  const Settings tx = make_settings(0x2468, 0x1357, ADD, true, true);
  const Settings rx = make_settings(0x3579, 0x1357, SUB, true, true);
  b.commit(port, tx, rx);
  for (const RegisterValue& entry : written_values()) {
    if (entry.offset >= REG_SET_PORT && entry.offset <= REG_SET_RX_ACTIONS) {
      b.expect_write(entry.offset, entry.value, true, "shadow after the commit");
    }
  }
  for (size_t k = 0; k < static_cast<size_t>(TSQ_DEPTH) + 3; ++k) {
    send_frame(b, false, port, frames[k % frames.size()]);
  }
  b.quiesce(200);
  b.read(REG_TSQ_TAG);
  b.read(REG_TSQ_TIME);
  for (const RegisterValue& entry : written_values()) {
    bool err = false;
    const uint32_t got = b.read(entry.offset, &err);
    if (err || (got & entry.mask) != (entry.value & entry.mask)) {
      b.fail("read back before the reset: " + hex(entry.offset) + " reads " + hex(got) + ", written " +
             hex(entry.value));
    }
  }

  // Egress traffic is in mid-frame when the reset comes. Ingress frames end before it, because
  // the receive domains keep running and frames after the reset count as errored.
  for (int other = 0; other < NUM_PORTS; ++other) {
    for (size_t k = 0; k < 12; ++k) send_frame(b, false, other, frames[(k + other) % frames.size()]);
    for (size_t k = 0; k < 2; ++k) send_frame(b, true, other, frames[(k + 2 * other) % frames.size()]);
  }
  b.run_core(61);

  // the reset follows the write's edge E at once
  const uint64_t begin = b.now();
  const uint64_t call = b.core_cycle();
  const uint64_t edge = call + 3;
  monitor->at_edge.insert({edge, [&b] { b.core_reset(RESET_CYCLES); }});
  b.expect_write(REG_SET_RX_LATENCY, 0x00ABCD, true, "write whose edge precedes the reset");
  if (b.core_cycle() != edge) {
    b.fail("testbench: the write completed at edge " + std::to_string(b.core_cycle()) + ", expected " +
           std::to_string(edge));
  }
  b.run_until([&] { return b.core_reset_left() == 0; }, 100);

  // every register, back to back from the first cycle after the reset
  const std::vector<RegisterValue> expected = reset_values();
  std::vector<uint32_t> addresses;
  for (const RegisterValue& entry : expected) addresses.push_back(entry.offset);
  addresses.push_back(REG_TSQ_TAG);
  const std::vector<ApbRead> reads = b.read_run(addresses);
  b.mark_fuzzy(begin > 200000 ? begin - 200000 : 0, b.now() + 200000);
  for (size_t k = 0; k < expected.size() && k < reads.size(); ++k) {
    const RegisterValue& entry = expected[k];
    if (reads[k].err || (reads[k].value & entry.mask) != entry.value) {
      char text[200];
      std::snprintf(text, sizeof(text), "read %zu after the core reset: 0x%03x reads 0x%08x PSLVERR %d, reset value 0x%08x",
                    k + 1, entry.offset, reads[k].value, reads[k].err, entry.value);
      b.fail(text);
    }
  }
  if (reads.size() != addresses.size()) {
    b.fail("testbench: " + std::to_string(reads.size()) + " reads in the run of " + std::to_string(addresses.size()));
  } else if (!reads.back().err || reads.back().value != 0) {
    b.fail("TSQ_TAG after the core reset reads " + hex(reads.back().value) + " without PSLVERR, expected zero with PSLVERR");
  }

  // LOAD and commit from the reset shadow
  b.expect_write(REG_PHC_CMD, PHC_LOAD, true, "LOAD of the reset shadow");
  wait_idle_phc(b);
  b.expect_write(REG_PHC_CMD, PHC_CAPTURE, true, "CAPTURE after the load");
  const uint32_t seconds = b.read(REG_PHC_SEC_LO) | b.read(REG_PHC_SEC_HI);
  const uint32_t nanoseconds = b.read(REG_PHC_NSEC);
  if (seconds != 0 || nanoseconds > 200) {
    b.fail("time after a LOAD of the reset shadow: " + std::to_string(seconds) + " s " +
           std::to_string(nanoseconds) + " ns, expected 0 s and a few cycles");
  }
  b.commit_go(0, Settings{}, Settings{}, true);
  for (size_t k = 0; k < 8; ++k) {
    send_frame(b, false, 0, frames[k]);
    send_frame(b, true, 0, frames[k + 8]);
  }
  b.quiesce(200);
  b.expect_read(REG_TSQ_STATUS, 0, "queue after frames with the reset actions");

  // actions alone written: latency and asymmetry stay at their reset values
  const Settings tx_add = make_settings(0, 0, ADD, true, false);
  const Settings rx_sub = make_settings(0, 0, SUB, true, false);
  b.expect_write(REG_SET_TX_ACTIONS, pack_actions(tx_add.actions), true, "SET_TX_ACTIONS");
  b.expect_write(REG_SET_RX_ACTIONS, pack_actions(rx_sub.actions), true, "SET_RX_ACTIONS");
  b.commit_go(0, tx_add, rx_sub, true);
  if (!wait_locked(b)) return;
  for (size_t k = 0; k < 16; ++k) {
    send_frame(b, false, 0, frames[k]);
    send_frame(b, true, 0, frames[15 - k]);
  }
  b.quiesce(200);
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Write data
// ----------------------------------------------------------------------------
// Consecutive writes of the settings shadow and the PHC shadow with data that changes every
// transfer, runs with no idle cycle between transfers and random idle gaps on a fixed seed, a
// back-to-back read-back and a use of each value.
void test_storage_write_data(Bench& b) {
  boot(b);
  const auto frames = load_frames("tsq_events");
  std::uniform_int_distribution<int> gap(0, 3);
  for (int round = 0; round < 12; ++round) {
    const int port = round % NUM_PORTS;
    Settings tx, rx;
    tx.latency = b.rng() & LATENCY_MASK;
    rx.latency = b.rng() & LATENCY_MASK;
    tx.asym = static_cast<int32_t>(b.rng() << 4) >> 4;
    for (int type = 0; type < 4; ++type) {
      tx.actions[type] = agr_model::Action{false, static_cast<int>(b.rng() % 4), (b.rng() & 1) != 0};
      rx.actions[type] = agr_model::Action{false, static_cast<int>(b.rng() % 3), (b.rng() & 1) != 0};
    }
    const std::vector<std::pair<uint32_t, uint32_t>> writes = {
        {REG_SET_PORT, static_cast<uint32_t>(port)},
        {REG_SET_TX_LATENCY, tx.latency},
        {REG_SET_RX_LATENCY, rx.latency},
        {REG_SET_ASYMMETRY, static_cast<uint32_t>(tx.asym) & ASYMMETRY_MASK},
        {REG_SET_TX_ACTIONS, pack_actions(tx.actions)},
        {REG_SET_RX_ACTIONS, pack_actions(rx.actions)},
    };
    if (round % 3 == 0) {
      for (const ApbRead& done : b.write_run(writes)) {
        if (done.err) b.fail("round " + std::to_string(round) + ": back-to-back write of " + hex(done.addr) + " refused");
      }
    } else {
      for (const auto& write : writes) {
        b.expect_write(write.first, write.second, true, "settings shadow");
        if (round % 3 == 2) b.run_core(static_cast<uint64_t>(gap(b.rng)));
      }
    }
    std::vector<uint32_t> addresses;
    for (const auto& write : writes) addresses.push_back(write.first);
    const std::vector<ApbRead> reads = b.read_run(addresses);
    for (size_t k = 0; k < writes.size() && k < reads.size(); ++k) {
      uint32_t want = writes[k].second;
      if (writes[k].first == REG_SET_ASYMMETRY) want = static_cast<uint32_t>(tx.asym);
      if (reads[k].value != want || reads[k].err) {
        b.fail("round " + std::to_string(round) + ": " + hex(writes[k].first) + " reads " + hex(reads[k].value) +
               ", written " + hex(want));
      }
    }
    b.commit_go(port, tx, rx, true);

    // time of day from the PHC shadow, used by the egress insertions
    const uint64_t seconds = (static_cast<uint64_t>(b.rng() & 0xFFFF) << 32) | b.rng();
    const uint32_t nanoseconds = b.rng() % NSEC_PER_SEC;
    if (round % 2) {
      b.expect_write(REG_PHC_SEC_HI, static_cast<uint32_t>(seconds >> 32), true, "PHC_SEC_HI");
      b.expect_write(REG_PHC_SEC_LO, static_cast<uint32_t>(seconds), true, "PHC_SEC_LO");
      b.run_core(static_cast<uint64_t>(gap(b.rng)));
      b.expect_write(REG_PHC_NSEC, nanoseconds, true, "PHC_NSEC");
    } else {
      for (const ApbRead& done : b.write_run({{REG_PHC_SEC_HI, static_cast<uint32_t>(seconds >> 32)},
                                              {REG_PHC_SEC_LO, static_cast<uint32_t>(seconds)},
                                              {REG_PHC_NSEC, nanoseconds}})) {
        if (done.err) b.fail("round " + std::to_string(round) + ": back-to-back write of " + hex(done.addr) + " refused");
      }
    }
    b.read_run({REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC});
    b.expect_write(REG_PHC_CMD, round % 3 == 1 ? PHC_STEP : PHC_LOAD, true, "LOAD or STEP");
    wait_idle_phc(b);
    for (size_t k = 0; k < 8; ++k) {
      send_frame(b, false, port, frames[(k + round) % frames.size()]);
      send_frame(b, true, port, frames[(k + 2 * round) % frames.size()]);
    }
    b.quiesce(100);
    b.expect_write(REG_PHC_CMD, PHC_CAPTURE, true, "CAPTURE");
    b.read_run({REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_RES_HI, REG_PHC_RES_LO});
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Queue reads
// ----------------------------------------------------------------------------
uint64_t start_egress(Bench& b, int port, const Frame& frame) {
  PathState& path = b.path(false, port);
  const size_t before = path.starts_driven;
  send_frame(b, false, port, frame, 0);
  b.run_until([&] { return path.starts_driven > before; }, 400);
  return b.core_cycle();
}

uint64_t irq_rise(CoreWatch& monitor, Bench& b, uint64_t from_cycle) {
  const size_t index = b.epochs().size() - 1;
  const std::vector<uint8_t>& irq = monitor.irq[index];
  for (size_t cycle = std::max<size_t>(from_cycle, 1); cycle < irq.size(); ++cycle) {
    if (irq[cycle] && !irq[cycle - 1]) return cycle;
  }
  return NONE;
}

// Pairs of TSQ_TAG and TSQ_TIME with no idle cycle between them, TSQ_TAG reads back to back, and
// a TSQ_TAG read whose edge falls a few cycles either side of a push, each against the entries that
// the model gives for the frames.
void test_storage_queue_reads(Bench& b) {
  auto monitor = attach(b);
  boot(b);
  const auto frames = load_frames("tsq_events");
  for (int port = 0; port < NUM_PORTS; ++port) {
    b.commit(port, make_settings(0x1100 + 0x40 * port, 0x77, ADD, (port & 1) != 0, true),
             make_settings(0, 0, PASS, false, false));
  }

  // entries from every port, one frame at a time so that the queue order is the start order
  uint64_t from = b.now();
  uint16_t sequence = 0x5000;
  auto fill = [&](int count) {
    for (int k = 0; k < count; ++k) {
      const int port = k % NUM_PORTS;
      send_frame(b, false, port, renumber(frames[k % frames.size()], sequence++));
      b.quiesce(20);
    }
    b.run_core(40);
  };
  fill(8);
  std::vector<Entry> want = frame_entries(b, false, from);
  if (want.size() != 8) b.fail("testbench: " + std::to_string(want.size()) + " queued frames of 8");
  b.expect_read(REG_TSQ_STATUS, static_cast<uint32_t>(want.size()), "TSQ_STATUS with eight entries");
  const std::vector<ApbRead> pairs =
      b.read_run({REG_TSQ_TAG, REG_TSQ_TIME, REG_TSQ_TAG, REG_TSQ_TIME, REG_TSQ_TAG, REG_TSQ_TAG, REG_TSQ_TIME,
                  REG_TSQ_TAG, REG_TSQ_TAG, REG_TSQ_TAG, REG_TSQ_TIME, REG_TSQ_TIME});
  // entry taken by each TSQ_TAG read, and the entry whose time each TSQ_TIME read must show
  const int tag_of[] = {0, -1, 1, -1, 2, 3, -1, 4, 5, 6, -1, -1};
  const int time_of[] = {-1, 0, -1, 1, -1, -1, 3, -1, -1, -1, 6, 6};
  for (size_t k = 0; k < pairs.size() && want.size() == 8; ++k) {
    const std::string what = "read " + std::to_string(k + 1) + " of a back-to-back run";
    if (pairs[k].err) b.fail(what + ": PSLVERR");
    if (tag_of[k] >= 0) {
      const Entry& entry = want[static_cast<size_t>(tag_of[k])];
      if (pairs[k].value != entry.tag) {
        b.fail(what + ": TSQ_TAG " + hex(pairs[k].value) + ", expected " + entry.what + " " + hex(entry.tag));
      }
    } else {
      const Entry& entry = want[static_cast<size_t>(time_of[k])];
      if (pairs[k].value != entry.time) {
        b.fail(what + ": TSQ_TIME " + hex(pairs[k].value) + ", expected the time of " + entry.what + " " +
               hex(entry.time));
      }
    }
  }
  b.expect_read(REG_TSQ_STATUS, 1, "TSQ_STATUS after seven pops");
  const std::vector<ApbRead> last = b.read_run({REG_TSQ_TAG, REG_TSQ_TIME, REG_TSQ_TAG, REG_TSQ_TIME});
  if (last.size() == 4 && want.size() == 8) {
    expect_entry(b, want[7], last[0].value, last[1].value, "last entry");
    if (!last[2].err || last[2].value != 0) b.fail("TSQ_TAG of the empty queue: " + hex(last[2].value));
    if (last[3].value != want[7].time) b.fail("TSQ_TIME after an empty read changed to " + hex(last[3].value));
  }

  // calibration of the push edge from o_irq with TSQ_PUSH alone enabled
  b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
  b.expect_write(REG_IRQ_ENABLE, IRQ_TSQ_PUSH, true, "IRQ_ENABLE");
  const Frame& probe = frames[1];
  uint64_t start = start_egress(b, 0, renumber(probe, sequence++));
  uint64_t cycle0 = b.phc_cycle();
  b.run_core(200);
  const uint64_t rise = irq_rise(*monitor, b, cycle0);
  if (rise == NONE) {
    b.fail("no o_irq rise from TSQ_PUSH after a queued frame");
    return;
  }
  const uint64_t lead = rise - cycle0;
  b.read_run({REG_TSQ_TAG, REG_TSQ_TIME});
  b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");

  // two entries waiting, then a pair of reads around the push of a third
  for (int delta = -3; delta <= 3; ++delta) {
    from = b.now();
    fill(2);
    b.expect_write(REG_IRQ_STATUS, IRQ_TSQ_PUSH, true, "IRQ_STATUS clear");
    start = start_egress(b, 1, renumber(probe, sequence++));
    cycle0 = b.phc_cycle();
    const int64_t wait = static_cast<int64_t>(lead) + delta - 3;
    if (wait > 0) b.run_core(static_cast<uint64_t>(wait));
    const uint64_t read_cycle = b.phc_cycle() + 2;
    const std::vector<ApbRead> race = b.read_run({REG_TSQ_TAG, REG_TSQ_TIME});
    b.run_core(60);
    const uint64_t push = irq_rise(*monitor, b, cycle0);
    want = frame_entries(b, false, from);
    const std::string what = "TSQ_TAG read in cycle " + std::to_string(static_cast<int64_t>(read_cycle) -
                                                                      static_cast<int64_t>(push)) +
                             " from the o_irq rise of a push";
    if (want.size() != 3 || race.size() != 2 || push == NONE) {
      b.fail("testbench: " + what + ": " + std::to_string(want.size()) + " entries expected");
      continue;
    }
    expect_entry(b, want[0], race[0].value, race[1].value, what);
    const std::vector<ApbRead> rest = b.read_run({REG_TSQ_TAG, REG_TSQ_TIME, REG_TSQ_TAG, REG_TSQ_TIME});
    expect_entry(b, want[1], rest[0].value, rest[1].value, what + ", next pop");
    expect_entry(b, want[2], rest[2].value, rest[3].value, what + ", pop of the pushed entry");
    b.expect_read(REG_TSQ_STATUS, 0, what + ", queue after three pops");
  }
  b.expect_read(REG_TSQ_DROPS, 0, "TSQ_DROPS");
  (void)start;
}

// ----------------------------------------------------------------------------
// CAPTURE
// ----------------------------------------------------------------------------
// CAPTURE at every cycle offset across a second rollover, then while a slew runs. The bench checks
// every PHC read against the model of the time-of-day clock.
void test_storage_capture(Bench& b) {
  boot(b);
  for (int slew = 0; slew < 2; ++slew) {
    load_time(b, 0x12345678ull + slew, NSEC_PER_SEC - 40);
    if (slew) {
      b.expect_write(REG_PHC_SLEW_RATE, 0x60000000, true, "PHC_SLEW_RATE");
      b.expect_write(REG_PHC_SLEW_TOTAL, static_cast<uint32_t>(-3000), true, "PHC_SLEW_TOTAL");
      b.expect_write(REG_PHC_CMD, PHC_SLEW, true, "SLEW");
    }
    for (int k = 0; k < 24; ++k) {
      b.expect_write(REG_PHC_CMD, PHC_CAPTURE, true, "CAPTURE");
      const std::vector<ApbRead> reads =
          b.read_run({REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_RES_HI, REG_PHC_RES_LO});
      if (k == 23 && reads[1].value != 0x12345679u + slew) {
        b.fail("captured seconds " + hex(reads[1].value) + " long after the rollover");
      }
      b.run_core(static_cast<uint64_t>(k % 3));
    }
  }
}

// ----------------------------------------------------------------------------
// Event capture around a step
// ----------------------------------------------------------------------------
// An event edge taken at core edge E_a from F - 3 to F + 3, F being the effect edge of a STEP. The
// time word must follow the rule C = T_{a+1} - 1.5 I in the time scale of cycle a + 1, and STEP must
// tell whether the epoch of cycle a + 1 differs from the epoch at intake.
void test_storage_event_step(Bench& b) {
  auto monitor = attach(b);
  boot(b);
  b.expect_write(REG_EVENT_CTRL, 0x1 | 0x2 | 0x8, true, "EVENT_CTRL");
  bool level[2] = {false, false};
  int trial = 0;
  for (int delta = -3; delta <= 3; ++delta) {
    for (int input = 0; input < 2; ++input, ++trial) {
      load_time(b, 40 + trial, 500000000);
      b.run_core(80);

      // input 1 is captured on its falling edge, so it is raised first
      if (input == 1) {
        b.set_event(1, true);
        level[1] = true;
        b.run_core(6);
      }
      b.expect_write(REG_PHC_SEC_HI, trial & 1 ? 0xFFFF : 0, true, "PHC_SEC_HI");
      b.expect_write(REG_PHC_SEC_LO, trial & 1 ? 0xFFFFFFFF : 1, true, "PHC_SEC_LO");
      b.expect_write(REG_PHC_NSEC, 250000000, true, "PHC_NSEC");
      const uint64_t call = b.core_cycle();
      const uint64_t effect = call + 3 + 2;
      size_t a = 0;
      monitor->at_edge.insert({effect + delta, [&b, &a, input, &level] {
                                 level[input] = !level[input];
                                 b.set_event(input, level[input]);
                                 a = b.phc_cycle();
                               }});
      b.expect_write(REG_PHC_CMD, PHC_STEP, true, "STEP");
      b.run_core(40);
      const std::vector<ApbRead> reads = b.read_run({REG_TSQ_TAG, REG_TSQ_TIME, REG_TSQ_STATUS});
      const std::string what = "event input " + std::to_string(input) + " taken at F" +
                               (delta < 0 ? "" : "+") + std::to_string(delta);
      const size_t index = b.epochs().size() - 1;
      const std::vector<uint8_t>& epochs = monitor->epoch[index];
      if (a == 0 || a + 12 >= epochs.size() || reads.size() != 3) {
        b.fail("testbench: " + what + ": the edge was not applied");
        continue;
      }
      const Timeline line = timeline(b, index);
      const uint32_t word = line.capture_word(a);
      TsqTag tag;
      tag.kind = true;
      tag.port = input;
      if (reads[0].err || (reads[0].value & 0x7FFFFFFF) != agr_model::pack_tag(tag) || reads[1].value != word) {
        b.fail(what + ": TSQ_TAG " + hex(reads[0].value) + " TSQ_TIME " + hex(reads[1].value) + ", expected tag " +
               hex(agr_model::pack_tag(tag)) + " time " + hex(word));
      }

      // STEP: the epoch of cycle a + 1 against the epoch of the intake cycle, a + 4 or later
      bool always = true, never = true;
      for (size_t k = a + 4; k <= a + 10; ++k) {
        const bool differs = epochs[k] != epochs[a + 1];
        always = always && differs;
        never = never && !differs;
      }
      const bool step = reads[0].value >> 31;
      if ((always && !step) || (never && step)) {
        b.fail(what + ": STEP " + std::to_string(step) + ", epoch " + std::to_string(epochs[a + 1]) +
               " in cycle a+1 and " + std::to_string(epochs[a + 4]) + " at the earliest intake");
      }
      if (reads[2].value != 0) b.fail(what + ": TSQ_STATUS " + hex(reads[2].value) + " after one pop");
      if (input == 1) {
        b.set_event(1, false);
        level[1] = false;
      } else {
        b.set_event(0, false);
        level[0] = false;
      }
      b.run_core(6);
    }
  }
  b.expect_read(REG_TSQ_DROPS, 0, "TSQ_DROPS");
}

// ----------------------------------------------------------------------------
// Strobe at the shortest period
// ----------------------------------------------------------------------------
struct Arming {
  size_t epoch;
  size_t access;
  Units target8;
  uint32_t period;
  size_t end;
};

void check_strobe(Bench& b, CoreWatch& monitor, const Arming& arm, size_t least) {
  const Timeline line = timeline(b, arm.epoch);
  const std::vector<uint8_t>& epochs = monitor.epoch[arm.epoch];
  const std::vector<uint8_t>& seen = monitor.strobe[arm.epoch];
  std::vector<size_t> want;
  Units target = arm.target8;
  size_t from = arm.access;
  while (true) {
    const size_t n = line.reached(target, from);
    if (n + 2 >= arm.end) break;
    if (n == arm.access || epochs[n] != epochs[n - 1]) {
      b.fail("strobe: the rule gives a missed target in cycle " + std::to_string(n));
      break;
    }
    want.push_back(n + 2);
    target += static_cast<Units>(arm.period) << 8;
    from = n + 1;
  }
  std::vector<size_t> rises;
  for (size_t cycle = arm.access + 1; cycle < arm.end && cycle < seen.size(); ++cycle) {
    if (seen[cycle] && !seen[cycle - 1]) rises.push_back(cycle);
    if (seen[cycle] && cycle + 1 < seen.size() && seen[cycle + 1]) {
      b.fail("o_strobe high for more than one cycle from cycle " + std::to_string(cycle));
    }
  }
  size_t first_bad = 0;
  while (first_bad < want.size() && first_bad < rises.size() && want[first_bad] == rises[first_bad]) first_bad++;
  if (rises != want) {
    char text[240];
    std::snprintf(text, sizeof(text),
                  "o_strobe with period %u: %zu rises, the rule gives %zu; first difference at pulse %zu "
                  "(seen cycle %zu, rule cycle %zu)",
                  arm.period, rises.size(), want.size(), first_bad,
                  first_bad < rises.size() ? rises[first_bad] : 0, first_bad < want.size() ? want[first_bad] : 0);
    b.fail(text);
  }
  if (want.size() < least) {
    b.fail("o_strobe: only " + std::to_string(want.size()) + " pulses in the window, " + std::to_string(least) +
           " needed");
  }
  std::printf("o_strobe period %u: %zu pulses checked\n", arm.period, rises.size());
}

void run_strobe(Bench& b, CoreWatch& monitor, uint64_t seconds, uint32_t nanoseconds, uint32_t period,
                uint64_t cycles, size_t least) {
  b.expect_write(REG_STROBE_SEC, static_cast<uint32_t>(seconds), true, "STROBE_SEC");
  b.expect_write(REG_STROBE_NSEC, nanoseconds, true, "STROBE_NSEC");
  b.expect_write(REG_STROBE_PERIOD, period, true, "STROBE_PERIOD");
  b.expect_write(REG_STROBE_CTRL, 1, true, "STROBE_CTRL arm");
  Arming arm{b.epochs().size() - 1, b.phc_cycle() - 1,
             (static_cast<Units>(seconds) * NSEC_PER_SEC + nanoseconds) << 8, period, 0};
  b.run_core(cycles);
  b.expect_read(REG_STROBE_CTRL, 1, "STROBE_CTRL while the schedule runs");
  b.expect_write(REG_STROBE_CTRL, 0, true, "STROBE_CTRL disarm");
  arm.end = b.phc_cycle();
  b.run_core(20);
  check_strobe(b, monitor, arm, least);
}

// Pulses every 32 ns across a second rollover at the reset increment and at the largest one.
void test_storage_strobe_min(Bench& b) {
  auto monitor = attach(b);
  boot(b);
  b.expect_write(REG_STROBE_PERIOD, STROBE_PERIOD_MIN - 1, false, "STROBE_PERIOD below the shortest");
  load_time(b, 9, NSEC_PER_SEC - 2600);
  run_strobe(b, *monitor, 9, NSEC_PER_SEC - 2000, STROBE_PERIOD_MIN, 2400, 150);

  b.expect_write(REG_PHC_INCR_FRAC, 0xFFFFFFFF, true, "PHC_INCR_FRAC");
  b.expect_write(REG_PHC_INCR_NS, 3, true, "PHC_INCR_NS");
  load_time(b, 0xFFFFFFFFull, NSEC_PER_SEC - 2600);
  run_strobe(b, *monitor, 0xFFFFFFFFull, NSEC_PER_SEC - 1900, STROBE_PERIOD_MIN, 1700, 150);

  b.expect_write(REG_PHC_INCR_FRAC, 0x00000001, true, "PHC_INCR_FRAC");
  b.expect_write(REG_PHC_INCR_NS, 1, true, "PHC_INCR_NS");
  load_time(b, 77, NSEC_PER_SEC - 2000);
  run_strobe(b, *monitor, 77, NSEC_PER_SEC - 1500, STROBE_PERIOD_MIN, 5000, 100);
  if (b.read(REG_IRQ_STATUS) & IRQ_STROBE_DISARM) b.fail("STROBE_DISARM set: a target was missed by counting");
}

// ----------------------------------------------------------------------------
// Ingress mailbox and the receive reset
// ----------------------------------------------------------------------------
// One queued ingress frame per trial, followed by a receive reset of its port that begins a chosen
// number of receive cycles after its start. Entries of frames sent before it must be queued, no
// entry may appear twice or belong to no frame, an entry lost at one distance must also be lost at
// every shorter one, and the frame must be queued once the reset comes long after it.
void test_storage_mailbox_reset(Bench& b) {
  boot(b);
  const auto frames = load_frames("tsq_events");
  const Frame& frame = frames[0];
  const int port = NUM_PORTS - 1;
  const Settings tx = make_settings(0, 0, PASS, false, false);
  const Settings rx = make_settings(0x2000, 0, SUB, false, true);
  for (int other = 0; other < NUM_PORTS; ++other) b.commit(other, tx, rx);
  if (!wait_locked(b)) return;
  const int size_words = static_cast<int>(frame.bytes.size() + 8) / 8 + 1;
  const int last = size_words + LATENCY + 24;

  std::map<uint32_t, int> taken;
  std::vector<bool> present;
  uint16_t sequence = 0x6000;
  for (int distance = 0; distance <= last; ++distance) {
    const uint16_t before = sequence++;
    const uint16_t probe = sequence++;
    send_frame(b, true, port, renumber(frame, before), 0);
    b.quiesce(30);
    const size_t id = send_frame(b, true, port, renumber(frame, probe), 0);
    PathState& path = b.path(true, port);
    b.run_until([&] { return path.starts_driven > id; }, 400);
    const uint64_t begin = b.now();

    // the start word is driven in the current receive cycle; the reset falls after distance more
    const uint64_t cycle = path.cycle;
    b.run_until([&] { return path.cycle + 1 >= cycle + static_cast<uint64_t>(distance) + 1; }, 200);
    b.rx_reset(port, RESET_CYCLES);
    b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);
    b.mark_fuzzy(begin > 100000 ? begin - 100000 : 0, b.now() + 100000);
    b.run_core(60);

    bool probe_seen = false, before_seen = false;
    for (int pop = 0; pop < 8; ++pop) {
      bool err = false;
      const uint32_t tag = b.read(REG_TSQ_TAG, &err);
      if (err) break;
      b.read(REG_TSQ_TIME);
      const TsqTag fields = agr_model::unpack_tag(tag);
      const bool ours = fields.ingress && fields.port == port && !fields.kind;
      if (!ours || (fields.seq_id != before && fields.seq_id != probe)) {
        b.fail("distance " + std::to_string(distance) + ": entry " + hex(tag) + " belongs to no frame sent");
        continue;
      }
      if (++taken[tag & 0x7FFFFFFF] > 1) b.fail("distance " + std::to_string(distance) + ": entry " + hex(tag) + " queued twice");
      if (fields.seq_id == before) before_seen = true;
      if (fields.seq_id == probe) probe_seen = true;
    }
    if (!before_seen) b.fail("distance " + std::to_string(distance) + ": the frame before the reset was not queued");
    present.push_back(probe_seen);
    b.expect_read(REG_TSQ_DROPS, 0, "distance " + std::to_string(distance) + ": TSQ_DROPS");

    // new settings and a new lock before the next trial
    b.expect_write(REG_RX_DROPPED, 0xFF, true, "RX_DROPPED clear");
    b.commit(port, tx, rx);
    if (!wait_locked(b)) return;
  }
  std::string list;
  for (size_t k = 0; k < present.size(); ++k) list += present[k] ? '1' : '0';
  std::printf("probe queued by distance from its start: %s\n", list.c_str());
  for (size_t k = 1; k < present.size(); ++k) {
    if (present[k - 1] && !present[k]) {
      b.fail("the probe was queued with the reset " + std::to_string(k - 1) + " cycles after its start but lost at " +
             std::to_string(k) + " (" + list + ")");
    }
  }
  if (!present.empty() && !present.back()) b.fail("the probe was lost even with the reset long after it (" + list + ")");
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Commit while a mailbox entry is held
// ----------------------------------------------------------------------------
// Queued frames run at the minimum gap on one port while a commit changes its ingress settings.
// The port copies the commit at the third or fourth receive edge after the core edge that ends the
// GO write, so a frame whose capture edge is that fourth edge may use either set; the trials place
// no start there. Every frame must be queued once with its own tag, its time from the settings of
// its sample cycle, and its correctionField edited by those settings.
void test_storage_commit_mailbox(Bench& b) {
  boot(b);
  const auto frames = load_frames("tsq_events");
  const int port = 1 % NUM_PORTS;
  const Settings tx = make_settings(0, 0x3210, PASS, false, false);
  const Settings rx[2] = {make_settings(0x100000, 0x3210, SUB, true, true), make_settings(0xF00000, 0x3210, ADD, false, true)};
  for (int other = 0; other < NUM_PORTS; ++other) b.commit(other, tx, rx[0]);
  if (!wait_locked(b)) return;

  const uint64_t from = b.now();
  uint16_t sequence = 0x7000;
  PathState& path = b.path(true, port);
  struct Popped {
    uint32_t tag, time;
    size_t epoch, cycle;
  };
  std::vector<Popped> pops;
  for (int trial = 0; trial < 28; ++trial) {
    const int next = (trial + 1) & 1;
    b.quiesce(40);
    b.write_shadow(port, tx, rx[next]);

    // Frame A starts near the GO edge, so that its entry is held while the port copies the commit.
    // Frame B follows at the minimum gap or later, captured from the fifth receive edge on.
    const uint64_t go = path.cycle + 30;
    const int lead = -12 + trial % 12;
    const uint64_t word_a = go + lead;
    const uint64_t word_b = std::max<uint64_t>(word_a + 10, go + 3) + trial % 3;
    const Frame frame_a = renumber(frames[trial % 8], sequence++);
    const Frame frame_b = renumber(frames[8 + trial % 8], sequence++);
    const size_t id_a = place_frame(b, port, frame_a, word_a, false);
    Send send;
    send.frame = frame_b;
    send.lane4 = 0;
    send.extra_gap = static_cast<int>(8 * word_b - (8 * word_a + 8 + frame_a.bytes.size()) - 8);
    b.send(true, port, send);
    const size_t id_b = id_a + 1;

    // the GO edge falls in receive cycle go, give or take one
    b.run_until([&] { return path.cycle + 3 >= go; }, 200);
    b.expect_write(REG_SET_COMMIT, 1, true, "SET_COMMIT GO");
    const uint64_t go_ps = b.now();
    uint32_t status = 1;
    for (int poll = 0; poll < 400 && (status & 1); ++poll) status = b.read(REG_SET_COMMIT);
    if (status & 1) b.fail("SET_COMMIT.BUSY still set");
    b.run_until([&] { return path.starts_driven > id_b; }, 400);
    b.run_core(20);

    // the new set applies from the fourth receive edge after the GO edge; frames captured at that
    // edge may use either set, and the placement keeps them away from it
    const Segment& segment = path.segments.back();
    std::vector<uint64_t> edges;
    for (uint64_t time : segment.time) {
      if (time > go_ps && edges.size() < 4) edges.push_back(time);
    }
    if (edges.size() < 4) {
      b.fail("testbench: receive edges after the GO edge not recorded");
      return;
    }
    Settings full = rx[next];
    full.asym = tx.asym;
    b.settings_change(true, port, edges[3], true, full);
    for (const StartInfo& start : segment.starts) {
      if (start.send_id != id_a && start.send_id != id_b) continue;
      const uint64_t capture = segment.time[start.index];
      int edge = 0;
      for (uint64_t time : segment.time) {
        if (time > go_ps && time <= capture) edge++;
      }
      if (capture == edges[3]) b.fail("testbench: a frame was captured at the fourth receive edge after GO");
      std::printf("trial %d: frame %c captured at receive edge %d after the GO edge\n", trial,
                  start.send_id == id_a ? 'A' : 'B', edge);
    }

    // pops keep the queue from filling
    for (int pop = 0; pop < 8; ++pop) {
      bool err = false;
      const uint32_t tag = b.read(REG_TSQ_TAG, &err);
      if (err) break;
      const uint32_t time = b.read(REG_TSQ_TIME);
      pops.push_back({tag, time, b.epochs().size() - 1, b.phc_cycle() - 1});
    }
  }
  b.quiesce(200);

  // every entry in order with its own tag and the time of its settings
  const std::vector<Entry> want = frame_entries(b, true, from);
  if (pops.size() != want.size()) {
    b.fail(std::to_string(pops.size()) + " entries popped for " + std::to_string(want.size()) + " queued frames");
  }
  size_t popped = 0;
  for (const Entry& entry : want) {
    if (popped >= pops.size()) break;
    const Popped& record = pops[popped++];
    expect_entry(b, entry, record.tag, record.time, "entry " + std::to_string(popped));
    auto shared = std::make_shared<Entry>(entry);
    const uint32_t seen = record.time;
    const size_t epoch = record.epoch;
    const size_t cycle = record.cycle;
    const uint64_t start_ps = entry.start_ps;
    const int number = static_cast<int>(popped);
    b.final_checks.push_back([&b, shared, seen, epoch, cycle, start_ps, number, port] {
      // the follower value of the sample is known once the path check has run
      const PathState& state = b.path(true, port);
      for (const Segment& segment : state.segments) {
        for (const StartInfo& start : segment.starts) {
          if (segment.time[start.index] != start_ps) continue;
          const agr_model::Sample sample = b.frame_sample(state, segment, start.index);
          const Timeline line = timeline(b, epoch);
          const double error =
              agr_model::time_word_error(seen, agr_model::ingress_time(sample, line.tod(cycle), line.res(cycle)));
          if (std::abs(error) > INGRESS_TOLERANCE_NS) {
            char text[200];
            std::snprintf(text, sizeof(text), "entry %d (%s): TSQ_TIME %.3f ns from the time its settings give",
                          number, shared->what.c_str(), error);
            b.fail(text);
          }
        }
      }
    });
  }
  bool err = false;
  b.read(REG_TSQ_TAG, &err);
  if (!err) b.fail("queue holds more entries than frames sent");
  b.expect_read(REG_TSQ_DROPS, 0, "TSQ_DROPS");
  if (want.size() < 56) b.fail("testbench: only " + std::to_string(want.size()) + " queued frames");
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
const RegisterTest registered[] = {
    {"storage_reset_values", test_storage_reset_values},
    {"storage_write_data", test_storage_write_data},
    {"storage_queue_reads", test_storage_queue_reads},
    {"storage_capture", test_storage_capture},
    {"storage_event_step", test_storage_event_step},
    {"storage_strobe_min", test_storage_strobe_min},
    {"storage_mailbox_reset", test_storage_mailbox_reset},
    {"storage_commit_mailbox", test_storage_commit_mailbox},
};

}  // namespace
